# Mitigation queue: a due row is dispatched within the stated bounds
[options]
mode bmc
depth 19

[engines]
abc bmc3

[script]
read_slang --unroll-limit=65536 -DRHM_CFG_FORMAL -DRHM_CFG_FORMAL_QUEUE -DRHM_NO_ASSERT -DRHM_FV_PROGRESS -f dv/formal/rhm_fv_mitq.f --top rhm_fv_mitq
prep -top rhm_fv_mitq
memory_map -keepdc
opt -keepdc -fast

[files]
rtl ../../rtl
dv/formal ../formal
