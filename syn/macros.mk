# asap7 fakeram and fakeregfile macros used by the synthesis views of the ram wrappers
MV_MACROS = fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(MV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# design sources with the ram wrappers replaced by their synthesis views
MV_RAM_WRAPPERS = common/mv_ram_sp.sv common/mv_ram_1r1w.sv
MV_SOURCES = \
	$(addprefix $(MV_ROOT)/rtl/,$(filter-out $(MV_RAM_WRAPPERS),$(shell cat $(MV_ROOT)/rtl/sources.f))) \
	$(MV_ROOT)/syn/ram/mv_ram_sp.sv \
	$(MV_ROOT)/syn/ram/mv_ram_1r1w.sv
