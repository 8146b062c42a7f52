`verilator_config
// Compile the PEs and combiners as modules of their own to shorten the C++ build
no_inline -module "fsh_ia_pe"
no_inline -module "fsh_ia_comb"
