# =============================================================================
# tests.mk: flow table unit tests
# =============================================================================

FTAB_TESTS := lookup collide insdel reloc full half flood reuse reread task clear fill
FTAB_SRCS  := dv/unit/ftab/ftab_hbm.sv dv/unit/ftab/ftab_tb.sv

define ftab_test
TESTS          += ftab_$1
ftab_$1_TOP    := ftab_$1
ftab_$1_FLISTS := $$(RTL.ftab) $$(MACROS_F) $$(CHK.ftab)
ftab_$1_SRCS   := $$(FTAB_SRCS) dv/unit/ftab/ftab_$1.sv
ftab_$1_DUT    := hd_ftab
ftab_$1_SEED   := 1
endef
$(foreach test,$(FTAB_TESTS),$(eval $(call ftab_test,$(test))))
