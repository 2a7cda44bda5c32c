# =============================================================================
# verilator_part.mk: split steps of a Verilator part and suite build
# =============================================================================
# Read after a makefile that Verilator wrote. part_verilated follows the
# part's V<part>_hier.mk and verilates the part with its hierarchical
# blocks, whose libraries are compiled meanwhile; PART_MAKEFILE names the
# part's own V<part>.mk. model_objects follows a model's V<top>.mk and
# compiles every object of the model without the link.

.PHONY: part_verilated model_objects

part_verilated: $(PART_MAKEFILE) $(VM_HIER_LIBS)

model_objects: $(VK_OBJS) $(VK_GLOBAL_OBJS) $(VK_USER_OBJS)
