# Row 24: the line copy loop of lc_link runs two iterations past the last beat
# The extra iterations write slices above the 512-bit line of rx_pkt_o, which
# SystemVerilog discards, so the netlist should not change.
# lc_link is the top. Its ports are the same in gold and gate, so if its
# outputs are equal for every input sequence, so are those of lc_bridge.

[gold]
read_slang gold/rtl/lc_pkg.sv gold/rtl/lc_link.sv --top lc_link
prep -top lc_link
memory_map
opt_clean

[gate]
read_slang gate/rtl/lc_pkg.sv gate/rtl/lc_link.sv --top lc_link
prep -top lc_link
memory_map
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 5
