# ============================================================================
# m015.eqy : column occupancy limit compared with >=
# ============================================================================

# Formal preset. The mid preset gives about 7,800 partitions, which do not
# finish in 15 minutes, and one merged partition did not finish either. The
# flop arrays of the column buffers are mapped to flops, because eqy's
# partitions take no memories, and the clock gates are open
# (clock_gate_open.sv), because the solver takes no latched clock. The
# 3,062 partitions took 18 minutes at two jobs, past the 15-minute limit of
# dv/mutants/eqy.sh, so this proof is run with --timeout 1800.

[gold]
read_slang -DSYNTHESIS -DELH_PRESET_FORMAL @GOLD_FILES@ @EQY@/clock_gate_open.sv --top elh_col
prep -top elh_col
memory_map
opt_clean
flatten

[gate]
read_slang -DSYNTHESIS -DELH_PRESET_FORMAL @GATE_FILES@ @EQY@/clock_gate_open.sv --top elh_col
prep -top elh_col
memory_map
opt_clean
flatten

[strategy pdr]
use sby
depth 10
engine abc pdr
