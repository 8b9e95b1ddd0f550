# Elaboration checks for one top

set top $::env(GDR_ELAB_TOP)

# Read and elaborate
yosys read_slang -f rtl/gdr_engine.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# Fail on latches, loops, undriven and multiply driven nets
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
yosys check -assert
