# Row 54: mismatch_seen_q of lc_lctl resets to one instead of zero
# The flag is read only as mismatch_q && !mismatch_seen_q. mismatch_q resets
# to zero as well, and in the first clock after reset the flag takes
# mismatch_q's value, so the two reset values meet only a zero mismatch_q.
# This is a sequential claim, so both registers are left unmatched, the
# status_o partition that carries mismatch_q is merged into its readers, and
# abc pdr proves the partitions that hold them by induction from reset. The sat
# strategy is not used here because it passed a visible reset value change
# in our runs.
# lc_lctl is the top. Its ports are the same in gold and gate, so if its
# outputs are equal for every input sequence, so are those of lc_bridge.

[gold]
read_slang gold/rtl/lc_pkg.sv gold/rtl/lc_cfg_pkg.sv gold/rtl/lc_lctl_sum.sv gold/rtl/lc_lctl_switch.sv gold/rtl/lc_lctl.sv --top lc_lctl
prep -top lc_lctl
memory_map
opt_clean

[gate]
read_slang gate/rtl/lc_pkg.sv gate/rtl/lc_cfg_pkg.sv gate/rtl/lc_lctl_sum.sv gate/rtl/lc_lctl_switch.sv gate/rtl/lc_lctl.sv --top lc_lctl
prep -top lc_lctl
memory_map
opt_clean

[match lc_lctl]
gold-nomatch mismatch_seen_q
gate-nomatch mismatch_seen_q
gold-nomatch mismatch_q
gate-nomatch mismatch_q

[collect *]
join *

[partition lc_lctl]
sticky status_o

[strategy pdr]
use sby
engine abc pdr
