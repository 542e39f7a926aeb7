# ============================================================================
# row77.ys : round-robin index, plus against minus offset
# ============================================================================

# Unchanged unit
read_slang --allow-toplevel-iface-ports --top bsk_writeback -G WRITE_IDS=15 -f @GOLD@
prep -top bsk_writeback
memory_map
flatten
rename bsk_writeback gold
design -stash gold

# Mutated copy
read_slang --allow-toplevel-iface-ports --top bsk_writeback -G WRITE_IDS=15 -f @GATE@
prep -top bsk_writeback
memory_map
flatten
rename bsk_writeback gate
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
