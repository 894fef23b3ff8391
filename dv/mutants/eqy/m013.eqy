# ============================================================================
# m013.eqy : APB bridge settle counter counting down
# ============================================================================

# The two settle counters hold different values while they count, so they
# are left unmatched and proved together with the state register that reads
# them. The gold design starts undefined, so equality is owed from its
# reset on.

[gold]
read_slang -DSYNTHESIS @GOLD_FILES@ @GOLD@/syn/asap7_icg.sv --top elh_apb_bridge
prep -top elh_apb_bridge
flatten

[gate]
read_slang -DSYNTHESIS @GATE_FILES@ @GATE@/syn/asap7_icg.sv --top elh_apb_bridge
prep -top elh_apb_bridge
flatten

[match elh_apb_bridge]
gold-nomatch settle_q
gate-nomatch settle_q

[strategy pdr]
use sby
depth 10
engine abc pdr
