# Elaboration checks of the full design
read_slang -DSYNTHESIS -f rtl/lc_bridge.f --top lc_bridge -y syn/models --libext .sv
hierarchy -check -top lc_bridge
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert
