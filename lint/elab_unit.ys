# one unit of ct_switch as its own top; lint/elab.sh fills in the top and its parameters
read_slang --no-proc @TOP@ -f rtl/ct_switch.f
hierarchy -check -top @MODULE@

# The passes of proc, less proc_prune. proc_prune only drops assignments that a later one
# overrides, and on the per-stream loop of the recovery unit it runs far longer than all the
# other proc passes together.
proc_clean
proc_rmdead
proc_init
proc_arst
proc_rom
proc_mux
proc_dlatch
proc_dff
proc_memwr
proc_clean
opt_expr -keepdc
opt_clean

# loops and multiple drivers
check -assert

# latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
