
[options]
mode prove

[engines]
abc pdr

[script]
read_slang chd_pkg.sv chd_ctl_reg_pkg.sv chd_ctl_pkg.sv chd_ctl_axil.sv ctl_axil_formal.sv --top ctl_axil_formal
prep -top ctl_axil_formal
async2sync

[files]
../../rtl/chd_pkg.sv
../../rtl/chd_ctl_reg_pkg.sv
../../rtl/chd_ctl_pkg.sv
../../rtl/chd_ctl_axil.sv
ctl_axil_formal.sv
