# Mitigation queue: the queue proof's depth reaches a second dispatch of a
# lane after its first job retired, also of the same row
[options]
mode cover
depth 18

[engines]
smtbmc yices

[script]
read_slang --unroll-limit=65536 -DRHM_CFG_FORMAL -DRHM_CFG_FORMAL_QUEUE -DRHM_NO_ASSERT -DRHM_FV_COVER -f dv/formal/rhm_fv_mitq.f --top rhm_fv_mitq
prep -top rhm_fv_mitq
memory_map -keepdc
opt -keepdc -fast

[files]
rtl ../../rtl
dv/formal ../formal
