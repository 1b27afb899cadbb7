# m040: the owed count of an alert back-off tested against all ones instead of
# zero before it is decremented, default build. The only new state is a rank
# that owes nothing wrapping to all ones on a further RFMab, which no output
# can see, because a rank is released at a count of one and only window_done
# loads the count again.
#
# The back-off registers and the RFM choice are left unmatched, so that they
# are proved as one sequential partition from the reset state. sim -w makes
# the reset state the initial state of both designs.

[gold]
read_slang -DRHM_NO_ASSERT -I gold/rtl/include gold/rtl/pkg/rhm_cfg_pkg.sv gold/rtl/pkg/rhm_pkg.sv gold/rtl/prim/rhm_sync_2ff.sv gold/rtl/rhm_prac_count.sv gold/rtl/rhm_prac.sv --top rhm_prac
prep -top rhm_prac
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w rhm_prac

[gate]
read_slang -DRHM_NO_ASSERT -I gate/rtl/include gate/rtl/pkg/rhm_cfg_pkg.sv gate/rtl/pkg/rhm_pkg.sv gate/rtl/prim/rhm_sync_2ff.sv gate/rtl/rhm_prac_count.sv gate/rtl/rhm_prac.sv --top rhm_prac
prep -top rhm_prac
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w rhm_prac

# Back-off state and RFM choice
[match rhm_prac]
gold-nomatch /^(owed|to_inject|alert_(state|stop|rfms|pending|take)|inject_|left_taken|window_|rank_(reason|wants)|rfm_(load|rank|reason|take)|fixed_take).*/
gate-nomatch /^(owed|to_inject|alert_(state|stop|rfms|pending|take)|inject_|left_taken|window_|rank_(reason|wants)|rfm_(load|rank|reason|take)|fixed_take).*/

# SAT first, and PDR for the sequential partitions and the rolling counters
[strategy sat]
use sat
depth 1
timeout 30

[strategy pdr]
use sby
engine abc pdr
