[tasks]
p2
p4
p16

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
p2: read_slang chd_pkg.sv chd_tr_gearbox.sv tr_gearbox_formal.sv --top tr_gearbox_formal -G SymbolsPerBeat=2
p4: read_slang chd_pkg.sv chd_tr_gearbox.sv tr_gearbox_formal.sv --top tr_gearbox_formal -G SymbolsPerBeat=4
p16: read_slang chd_pkg.sv chd_tr_gearbox.sv tr_gearbox_formal.sv --top tr_gearbox_formal -G SymbolsPerBeat=16
prep -top tr_gearbox_formal
async2sync

[files]
../../rtl/chd_pkg.sv
../../rtl/chd_tr_gearbox.sv
tr_gearbox_formal.sv
