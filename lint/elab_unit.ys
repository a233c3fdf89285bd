# one unit of ct_switch as its own top; lint/elab.sh fills in the top and its parameters
read_slang @TOP@ -f rtl/ct_switch.f
hierarchy -check -top @MODULE@
proc
opt_clean

# loops and multiple drivers
check -assert

# latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
