`verilator_config

// The floating-point lane is built once as a block of its own and shared by every instance. Inlined, its
// 128 copies in the top-level bench made more than a third of the generated C++.
hier_block -module "bk_data_lane"
