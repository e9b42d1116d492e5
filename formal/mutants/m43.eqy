# Row 43: the lowest-page loop of lc_home_recall starts at TagsPerWord + 1
# Its first two iterations read mask_q above its top bit. Such a read gives X,
# and an if whose condition is X takes its else branch, so those iterations
# never assign page. The gate models the reads as zero (setundef -zero),
# which is exactly that behaviour. The gold gets the same, for its reads of
# home_owner past the last turn, so that no gold bit is left as don't-care.
# lc_home_recall is the top. Its ports are the same in gold and gate, so if
# its outputs are equal for every input sequence, so are those of lc_bridge.

[gold]
read_slang gold/rtl/lc_pkg.sv gold/rtl/lc_region_pkg.sv gold/rtl/lc_sf_pkg.sv gold/rtl/lc_home_recall.sv --top lc_home_recall
prep -top lc_home_recall
memory_map
opt_clean
setundef -zero

[gate]
read_slang gate/rtl/lc_pkg.sv gate/rtl/lc_region_pkg.sv gate/rtl/lc_sf_pkg.sv gate/rtl/lc_home_recall.sv --top lc_home_recall
prep -top lc_home_recall
memory_map
opt_clean
setundef -zero

[collect *]
join *

[strategy sat]
use sat
depth 5
