// ============================================================================
// shared_code.vlt : modules kept out of line in simulation models
// ============================================================================

`verilator_config

// Every module is inlined by default, so a model holds one copy of the code
// of each instance. The modules below have many instances with the same
// parameters (128 row and column buffers on the mid preset), so they are kept
// out of line and their code is compiled once. This cut the generated code of
// the mid-preset top from 285 MB to 160 MB and its tests ran about 9 % slower.
// Modules whose parameters differ between instances gain nothing here, so
// the units of the switch take no instance index as a parameter.

// Units of the switch
no_inline -module "elh_sub"
no_inline -module "elh_row"
no_inline -module "elh_col"
no_inline -module "elh_out_port"

// Buffers, mirrors and arbiters
no_inline -module "elh_vc_buf"
no_inline -module "elh_credit_mirror"
no_inline -module "elh_arb_age"
no_inline -module "elh_arb_rr"
no_inline -module "elh_col_arb"
no_inline -module "elh_col_oldest"
no_inline -module "elh_sub_alloc"

// Input port parts
no_inline -module "elh_in_check"
no_inline -module "elh_in_credit"
no_inline -module "elh_in_free"
no_inline -module "elh_in_queue"
no_inline -module "elh_in_sched"
no_inline -module "elh_in_read"
no_inline -module "elh_in_row_credit"
no_inline -module "elh_pwr_bank"

// Wrappers
no_inline -module "elh_ram_1p"
no_inline -module "elh_secded_enc"
no_inline -module "elh_secded_dec"
no_inline -module "elh_clk_gate"
no_inline -module "elh_sync"
no_inline -module "elh_rst_sync"
