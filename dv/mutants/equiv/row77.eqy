# ============================================================================
# row77.eqy : round-robin index, plus against minus offset
# ============================================================================

[gold]
read_slang --allow-toplevel-iface-ports --top bsk_writeback -G WRITE_IDS=15 -f @GOLD@
prep -top bsk_writeback
memory_map
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports --top bsk_writeback -G WRITE_IDS=15 -f @GATE@
prep -top bsk_writeback
memory_map
opt_clean

[strategy sat]
use sat
depth 5
