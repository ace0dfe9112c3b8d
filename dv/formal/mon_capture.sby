[tasks]
safety
progress

[options]
safety: mode prove
safety: depth 12
progress: mode prove
progress: depth 12

[engines]
safety: smtbmc yices
progress: smtbmc yices

[script]
safety: read_slang chd_pkg.sv free_ram.sv chd_mon_capture.sv mon_capture_formal.sv --top mon_capture_formal -G MaxBeats=8
progress: read_slang chd_pkg.sv free_ram.sv chd_mon_capture.sv mon_capture_formal.sv --top mon_capture_formal -G MaxBeats=4 -G RowWidth=512 -G CheckProgress=1 -G ProgressBound=312 -G ReadyWait=4
prep -top mon_capture_formal
async2sync

[files]
../../rtl/chd_pkg.sv
../../rtl/chd_mon_capture.sv
free_ram.sv
mon_capture_formal.sv
