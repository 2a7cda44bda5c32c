# =============================================================================
# hd_age.mk: layout of the aging unit, whole
# =============================================================================
PNR_UNITS += hd_age

PNR_MODULES.hd_age := hd_age

# The tests that hold the whole unit; those of the wheel alone never reach
# the netlist
PNR_TESTS.hd_age := $(foreach test,$(UNIT_TESTS.age),$(if $(filter hd_age,$($(test)_DUT)),$(test)))

PNR_SHELL.hd_age := dv/pnr/hd_age.sv
