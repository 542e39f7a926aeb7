# ============================================================================
# row68.ys : extra pass of the lookahead room loop
# ============================================================================

# Unchanged unit
read_slang --allow-toplevel-iface-ports --top bsk_bt_xlate -f @GOLD@
prep -top bsk_bt_xlate
memory_map
flatten
rename bsk_bt_xlate gold
design -stash gold

# Mutated copy
read_slang --allow-toplevel-iface-ports --top bsk_bt_xlate -f @GATE@
prep -top bsk_bt_xlate
memory_map
flatten
rename bsk_bt_xlate gate
design -stash gate

# Registers matched by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
