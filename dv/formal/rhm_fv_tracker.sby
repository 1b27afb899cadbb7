# Tracker: no estimate below the true count
[options]
mode bmc
depth 19

[engines]
abc bmc3

[script]
read_slang -DRHM_CFG_FORMAL -DRHM_NO_ASSERT -f dv/formal/rhm_fv_tracker.f --top rhm_fv_tracker
prep -top rhm_fv_tracker
memory_map -keepdc
opt -keepdc -fast

[files]
rtl ../../rtl
dv/formal ../formal
