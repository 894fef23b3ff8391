// ============================================================================
// gate_top.vlt : netlist units kept out of line
// ============================================================================

`verilator_config

// Merged units of the netlist, named by syn/gate_dedup.py
no_inline -module "elh_*_netlist*"
