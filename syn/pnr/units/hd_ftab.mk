# =============================================================================
# hd_ftab.mk: layout of the flow table, module by module
# =============================================================================
PNR_UNITS += hd_ftab

PNR_MODULES.hd_ftab := hd_ftab_task hd_ftab_park hd_ftab_resid hd_ftab_fp hd_ftab_half \
  hd_ftab_slow hd_ftab_own hd_ftab_dlv hd_ftab_look hd_ftab_op

# The tables are taken at reduced sizes: 128 half-open sets (8,192 in the
# block) and a fingerprint store of 2^16 buckets (2^22). The write-back
# operations and a mover pass on only the set index, and are taken at the 64
# sets of the unit tests. The other modules have the unit's own parameters.
PNR_PARAMS.hd_ftab_look := LOCKS=96
PNR_PARAMS.hd_ftab_fp   := ID_W=82 FP_BUCKET_BITS=16
PNR_PARAMS.hd_ftab_half := SET_BITS=7
PNR_PARAMS.hd_ftab_park := SET_BITS=7
PNR_PARAMS.hd_ftab_slow := HALF_SET_BITS=6
PNR_PARAMS.hd_ftab_op   := HALF_SET_BITS=6

PNR_TESTS.hd_ftab_task  := ftab_task ftab_clear ftab_passwrite
PNR_TESTS.hd_ftab_park  := ftab_park_reduced ftab_retry_reduced ftab_clear_reduced
PNR_TESTS.hd_ftab_resid := ftab_insdel ftab_reuse ftab_ownlocked
PNR_TESTS.hd_ftab_fp    := ftab_lookup_reduced ftab_insdel_reduced ftab_clear_reduced
PNR_TESTS.hd_ftab_half  := ftab_half_reduced ftab_park_reduced ftab_lookup_reduced ftab_clear_reduced
PNR_TESTS.hd_ftab_slow  := ftab_full ftab_passwrite ftab_ownlocked
PNR_TESTS.hd_ftab_own   := ftab_insdel ftab_ownfail ftab_ownlocked
PNR_TESTS.hd_ftab_dlv   := ftab_lookup ftab_reread ftab_readfail ftab_stream
PNR_TESTS.hd_ftab_look  := ftab_lookup ftab_collide ftab_passlocked ftab_burst
PNR_TESTS.hd_ftab_op    := ftab_insdel ftab_full ftab_passwrite

PNR_SHELL.hd_ftab_task := dv/pnr/hd_ftab_task.sv
PNR_SHELL.hd_ftab_own  := dv/pnr/hd_ftab_own.sv
PNR_SHELL.hd_ftab_look := dv/pnr/hd_ftab_look.sv
PNR_SHELL.hd_ftab_fp   := dv/pnr/hd_ftab_fp.sv
PNR_SHELL.hd_ftab_half := dv/pnr/hd_ftab_half.sv
PNR_SHELL.hd_ftab_park := dv/pnr/hd_ftab_park.sv
PNR_SHELL.hd_ftab_slow := dv/pnr/hd_ftab_slow.sv
PNR_SHELL.hd_ftab_op   := dv/pnr/hd_ftab_op.sv
