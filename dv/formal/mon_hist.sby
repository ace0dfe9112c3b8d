[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang chd_pkg.sv free_ram.sv chd_mon_hist.sv mon_hist_formal.sv --top mon_hist_formal
prep -top mon_hist_formal
async2sync

[files]
../../rtl/chd_pkg.sv
../../rtl/chd_mon_hist.sv
free_ram.sv
mon_hist_formal.sv
