# input tile of the layout build, whole or by unit

MV_MACROS = fakeram7_64x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# the cell buffer banks go on fakeram7_64x256, as in the whole switch of this build
MV_RAM_WRAPPERS = common/mv_ram_sp.sv common/mv_ram_1r1w.sv
MV_TILE_SOURCES = \
	$(addprefix $(MV_ROOT)/rtl/,$(filter-out $(MV_RAM_WRAPPERS),$(shell cat $(MV_ROOT)/rtl/sources.f))) \
	$(MV_ROOT)/syn/ram/mv_ram_sp.sv \
	$(MV_ROOT)/syn/ram/mv_ram_1r1w.sv
export VERILOG_DEFINES = -DMV_BUILD_PNR -DMV_RAM_SP_64X256
