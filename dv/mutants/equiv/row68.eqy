# ============================================================================
# row68.eqy : extra pass of the lookahead room loop
# ============================================================================

[gold]
read_slang --allow-toplevel-iface-ports --top bsk_bt_xlate -f @GOLD@
prep -flatten -top bsk_bt_xlate
memory_map
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports --top bsk_bt_xlate -f @GATE@
prep -flatten -top bsk_bt_xlate
memory_map
opt_clean

[strategy sat]
use sat
depth 5
