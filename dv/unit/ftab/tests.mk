# =============================================================================
# tests.mk: flow table unit tests
# =============================================================================

# The tests share one build of hd_ftab, behind the flat ports of ftab_flat, in
# a simulator that takes prebuilt parts. The preload and half-open aging tests
# reach into the design and build the unit with themselves.
FTAB_TESTS := lookup collide insdel reloc full half flood reuse reread task clear fill rate stream refuse burst
FTAB_TESTS += halfrecord halftime park retry clearslice clearpaused readfail ownfail passlocked
FTAB_TESTS += passwrite ownlocked newflows clearretry
FTAB_SRCS  := rtl/ftab/hd_ftab_pkg.sv dv/unit/ftab/ftab_hbm.sv dv/unit/ftab/ftab_tb.sv

define ftab_test
TESTS              += ftab_$1
ftab_$1_TOP        := ftab_$1
ftab_$1_FLISTS     := $$(RTL.ftab) $$(MACROS_F) $$(CHK.ftab) dv/unit/ftab/ftab.f
ftab_$1_SRCS       := $$(FTAB_SRCS) dv/unit/ftab/ftab_$1.sv
ftab_$1_DUT        := hd_ftab
ftab_$1_SEED       := 1
ftab_$1_PART       := ftab_flat
ftab_$1_PART_PARAMS := HALF_SET_BITS=6
ftab_$1_PART_FLISTS := $$(RTL.ftab) $$(MACROS_F) $$(CHK.ftab) dv/unit/ftab/ftab.f
ftab_$1_TB_FLISTS  := rtl/common/common.f
endef
$(foreach test,$(FTAB_TESTS),$(eval $(call ftab_test,$(test))))

# Copies at the reduced table sizes of the unit's layout: 128 half-open sets,
# the fewest that keep the retry queue in a RAM, and a fingerprint store of
# 2^16 buckets
FTAB_REDUCED_TESTS := lookup insdel clear half park retry

define ftab_reduced_test
TESTS                       += ftab_$1_reduced
ftab_$1_reduced_TOP         := ftab_$1_reduced
ftab_$1_reduced_FLISTS      := $$(RTL.ftab) $$(MACROS_F) $$(CHK.ftab) dv/unit/ftab/ftab.f
ftab_$1_reduced_SRCS        := $$(FTAB_SRCS) dv/unit/ftab/ftab_$1_reduced.sv
ftab_$1_reduced_DUT         := hd_ftab
ftab_$1_reduced_SEED        := 1
ftab_$1_reduced_PART        := ftab_flat
ftab_$1_reduced_PART_PARAMS := HALF_SET_BITS=7 FP_BUCKET_BITS=16
ftab_$1_reduced_PART_FLISTS := $$(RTL.ftab) $$(MACROS_F) $$(CHK.ftab) dv/unit/ftab/ftab.f
ftab_$1_reduced_TB_FLISTS   := rtl/common/common.f
endef
$(foreach test,$(FTAB_REDUCED_TESTS),$(eval $(call ftab_reduced_test,$(test))))

TESTS             += ftab_preload
ftab_preload_TOP    := ftab_preload
ftab_preload_FLISTS := $(RTL.ftab) $(MACROS_F) $(CHK.ftab) dv/unit/ftab/ftab.f
ftab_preload_SRCS   := dv/unit/ftab/ftab_preload.sv $(FTAB_SRCS) dv/top/env/hd_tb_preload_pkg.sv dv/top/env/hd_tb_preload_tile.sv dv/top/env/hd_tb_preload.sv
ftab_preload_DUT    := hd_ftab
ftab_preload_SEED   := 1

TESTS               += ftab_halfage
ftab_halfage_TOP    := ftab_halfage
ftab_halfage_FLISTS := $(RTL.ftab) $(MACROS_F) $(CHK.ftab) dv/unit/ftab/ftab.f
ftab_halfage_SRCS   := dv/unit/ftab/ftab_halfage.sv $(FTAB_SRCS)
ftab_halfage_DUT    := hd_ftab
ftab_halfage_SEED   := 1

TESTS                += ftab_halfpipe
ftab_halfpipe_TOP    := ftab_halfpipe
ftab_halfpipe_FLISTS := $(RTL.ftab) $(MACROS_F) $(CHK.ftab)
ftab_halfpipe_SRCS   := rtl/ftab/hd_ftab_pkg.sv dv/unit/ftab/ftab_halfpipe.sv
ftab_halfpipe_DUT    := hd_ftab_half
ftab_halfpipe_SEED   := 1
