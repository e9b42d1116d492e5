# Elaboration checks of lc_sf as its own top, which lc_bridge does not instantiate yet
read_slang -DSYNTHESIS -f rtl/lc_bridge.f --top lc_sf -y syn/models --libext .sv
hierarchy -check -top lc_sf
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert
