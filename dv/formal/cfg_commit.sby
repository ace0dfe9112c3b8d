[tasks]
in_domain
out_domain

[options]
mode prove

[engines]
abc pdr

[script]
in_domain: read_slang chd_pkg.sv chd_cfg_commit.sv cfg_commit_formal.sv --top cfg_commit_formal -G OutDomain=0
out_domain: read_slang chd_pkg.sv chd_cfg_commit.sv cfg_commit_formal.sv --top cfg_commit_formal -G OutDomain=1
prep -top cfg_commit_formal
async2sync

[files]
../../rtl/chd_pkg.sv
../../rtl/chd_cfg_commit.sv
cfg_commit_formal.sv
