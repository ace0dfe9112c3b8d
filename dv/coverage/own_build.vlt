`verilator_config

// Keep the AXI4 memory model out of line in a top-level testbench with two harnesses. Inlined
// into both specializations of the harness, its unpacked burst struct is written twice into
// one C++ header and the compile stops with a redefinition error.
no_inline -module "chd_axi_mem"
