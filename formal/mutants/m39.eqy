# Row 39: the tie-off of trk_cand_o in the g_unused branch of lc_port_coh
# The full-size configuration has num_domains equal to MaxDomains, so that
# branch is never built and gold and gate elaborate to the same netlist.
# lc_port_coh is the top. Its ports are the same in gold and gate, so if its
# outputs are equal for every input sequence, so are those of lc_bridge.

[gold]
read_slang gold/rtl/lc_pkg.sv gold/rtl/lc_region_pkg.sv gold/rtl/lc_port_pkg.sv gold/rtl/lc_port_stage.sv gold/rtl/lc_port_stall.sv gold/rtl/lc_port_coh.sv --top lc_port_coh
prep -top lc_port_coh
memory_map
opt_clean

[gate]
read_slang gate/rtl/lc_pkg.sv gate/rtl/lc_region_pkg.sv gate/rtl/lc_port_pkg.sv gate/rtl/lc_port_stage.sv gate/rtl/lc_port_stall.sv gate/rtl/lc_port_coh.sv --top lc_port_coh
prep -top lc_port_coh
memory_map
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 5
