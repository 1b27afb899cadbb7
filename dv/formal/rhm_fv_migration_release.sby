# No lost write during migration, bounded, with the front end always ready:
# a whole move, its release and the first requests at the new location
[options]
mode bmc
depth 42

[engines]
abc bmc3

[script]
read_slang -DRHM_CFG_FORMAL_QUAR -DRHM_NO_ASSERT -DRHM_FV_FRONT_READY -f dv/formal/rhm_fv_migration.f --top rhm_fv_migration
prep -top rhm_fv_migration
flatten

[files]
rtl ../../rtl
dv/formal ../formal
