# No lost write during migration, bounded, with every input free: the copy,
# the hold and the pointer writes of a move
[options]
mode bmc
depth 32

[engines]
abc bmc3

[script]
read_slang -DRHM_CFG_FORMAL_QUAR -DRHM_NO_ASSERT -f dv/formal/rhm_fv_migration.f --top rhm_fv_migration
prep -top rhm_fv_migration
flatten

[files]
rtl ../../rtl
dv/formal ../formal
