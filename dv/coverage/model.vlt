`verilator_config
// Keep tad_mac a class of its own rather than inlined into tad_array, which
// took the small model's C++ from 711 MB to 543 MB
no_inline -module "tad_mac"
