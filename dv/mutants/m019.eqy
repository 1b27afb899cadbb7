# m019: the retirement loop of rhm_vref with an inclusive bound, default build.
# Its extra pass reads past the end of table_q and writes past the end of
# complete, so it should change no register and no output.

[gold]
read_slang -DRHM_NO_ASSERT -I gold/rtl/include gold/rtl/pkg/rhm_cfg_pkg.sv gold/rtl/pkg/rhm_pkg.sv gold/rtl/rhm_vref.sv --top rhm_vref
prep -top rhm_vref

[gate]
read_slang -DRHM_NO_ASSERT -I gate/rtl/include gate/rtl/pkg/rhm_cfg_pkg.sv gate/rtl/pkg/rhm_pkg.sv gate/rtl/rhm_vref.sv --top rhm_vref
prep -top rhm_vref

# Signals merged by first letter, to keep the number of yosys runs low. The
# job table and the match and neighbour registers stay split by bit, because
# their feedback makes one large partition too slow for either engine.
[partition *]
merge /[a-c].*/
merge /[d-h].*/
merge /i.*/
merge /[p-s].*/

# SAT first, and PDR where SAT times out (the swizzle's row multiplexers)
[strategy sat]
use sat
depth 1
timeout 60

[strategy pdr]
use sby
engine abc pdr
