PNR_DIR = $(BUILD_DIR)/pnr
# the input tile is laid out unit by unit, because it is far above 40,000 cells
PNR_TILE_UNITS = ingress admission voq weight cellread
PNR_BLOCKS ?= egress sched xbar $(PNR_TILE_UNITS)
GATE_DIR = $(BUILD_DIR)/gate
IVERILOG ?= iverilog
VVP ?= vvp

# platform cell models and the project's own macro models
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(ASAP7_CELLS)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_MACROS = $(wildcard syn/ram/sim/*.sv)
GATE_RESET_CHECK = dv/gate/mv_gate_reset_check.sv
GATE_VERILATOR_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/DFFHQx4_ASAP7_75t_R.v
# the cell models warn on their timing checks, so warnings do not stop the build
GATE_VFLAGS = $(TOPDV_VFLAGS) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD

.PHONY: pnr pnr-layout pnr-check pnr-gate pnr-synth-switch pnr-synth-tile

# the gate checks use the netlists of the layout runs, so they start after them
pnr:
	@status=0; $(MAKE) --no-print-directory pnr-layout || status=1; \
	  $(MAKE) --no-print-directory pnr-gate || status=1; exit $$status

# the blocks run one after the other to stay within the memory of the machine
pnr-layout:
	@mkdir -p $(PNR_DIR)
	@for block in $(PNR_BLOCKS); do \
	  echo "pnr: laying out $$block, log in $(PNR_DIR)/$$block.log"; \
	  syn/pnr/run_pnr.sh $$block $(PNR_DIR)/$$block > $(PNR_DIR)/$$block.log 2>&1 || \
	    { echo "pnr: the flow stopped on $$block"; tail -20 $(PNR_DIR)/$$block.log; }; \
	done
	@$(MAKE) --no-print-directory pnr-check

pnr-check:
	python3 syn/pnr/check_pnr.py $(foreach block,$(PNR_BLOCKS),$(block)=$(PNR_DIR)/$(block))

# the whole switch of the layout build, synthesized only, because it is far
# too large to lay out on this machine
pnr-synth-switch:
	syn/pnr/run_pnr.sh switch $(PNR_DIR)/switch synth

pnr-synth-tile:
	syn/pnr/run_pnr.sh tile $(PNR_DIR)/tile synth

# A unit's synthesized netlist takes the place of its rtl in the switch, which
# then runs one top-level case. The netlist also goes through reset in Icarus
# from unknown flops and memories.
# $(1) block, $(2) build, $(3) rtl and checker files replaced, $(4) cases
define PNR_GATE
PNR_GATE_UNITS += $(1)
GATE_NETLIST_$(1) = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
GATE_SHIM_$(1) = $$(filter-out %_reset_tb.sv,$$(wildcard dv/gate/$(1)/*.sv)) $$(GATE_RENAMED_$(1))
GATE_RTL_$(1) = $$(addprefix rtl/,$$(filter-out $(3),$$(shell cat rtl/sources.f rtl/checkers.f)))

.PHONY: pnr-gate-$(1) pnr-gate-test-$(1) pnr-gate-reset-$(1)
pnr-gate-$(1): pnr-gate-test-$(1) pnr-gate-reset-$(1)

$$(GATE_NETLIST_$(1)):
	@mkdir -p $(PNR_DIR)/$(1)
	syn/pnr/run_pnr.sh $(1) $(PNR_DIR)/$(1) synth
	@test -s $$@ || { echo "gate: synthesis of $(1) wrote no netlist"; exit 1; }

$(GATE_DIR)/$(1)/$(2)/Vmv_switch: $$(GATE_NETLIST_$(1)) $$(GATE_MACROS) $$(TOPDV_TB) $$(GATE_SHIM_$(1)) \
	  $$(GATE_RTL_$(1)) dv/gate/DFFHQx4_ASAP7_75t_R.v
	@mkdir -p $$(@D)
	@echo "gate: building the $(2) switch on the $(1) netlist"
	@{ $$(VERILATOR) $$(if $$(GATE_FLAT_$(1)),$$(filter-out --hierarchical,$$(GATE_VFLAGS)),$$(GATE_VFLAGS)) \
	  -Mdir $$(@D) -o Vmv_switch -CFLAGS -DMV_BUILD_$$(shell echo $(2) | tr a-z A-Z) \
	  +define+MV_BUILD_$$(shell echo $(2) | tr a-z A-Z) rtl/lint.vlt dv/tb/hier.vlt $$(GATE_RTL_$(1)) \
	  $$(GATE_VERILATOR_CELLS) $$(GATE_MACROS) $$(GATE_NETLIST_$(1)) $$(GATE_SHIM_$(1)) $$(TOPDV_CPP) && \
	  $$(MAKE) -C $$(@D) -j $$(TOPDV_JOBS) $$(TOPDV_OPT) \
	    $$(if $$(GATE_FLAT_$(1)),-f Vmv_switch.mk,-f Vmv_switch_hier.mk hier_build); } \
	  > $$(@D)/verilate.log 2>&1 || { tail -40 $$(@D)/verilate.log; exit 1; }

pnr-gate-test-$(1): $(GATE_DIR)/$(1)/$(2)/Vmv_switch
	python3 dv/run_tests.py --build-dir $(GATE_DIR)/$(1) --jobs 1 --builds $(2) --only $(4) --timeout 3600

# iverilog can report an internal error and still exit with 0
$(GATE_DIR)/$(1)/reset.vvp: $$(GATE_NETLIST_$(1)) $$(GATE_MACROS) $$(GATE_RESET_CHECK) dv/gate/$(1)/mv_$(1)_reset_tb.sv
	@mkdir -p $$(@D)
	$$(IVERILOG) -g2012 -o $$@ -s mv_$(1)_reset_tb $$(GATE_CELLS) $$(GATE_MACROS) $$(GATE_NETLIST_$(1)) \
	  $$(GATE_RESET_CHECK) dv/gate/$(1)/mv_$(1)_reset_tb.sv > $$(@D)/iverilog.log 2>&1 || \
	  { cat $$(@D)/iverilog.log; rm -f $$@; exit 1; }
	@cat $$(@D)/iverilog.log
	@! grep -qi error $$(@D)/iverilog.log || { echo "gate: iverilog reported an error"; rm -f $$@; exit 1; }

pnr-gate-reset-$(1): $(GATE_DIR)/$(1)/reset.vvp
	$$(VVP) -n $$< | tee $(GATE_DIR)/$(1)/reset.log
	@grep -q '^PASS' $(GATE_DIR)/$(1)/reset.log
endef

$(eval $(call PNR_GATE,sched,small,sched/%,on_off_mixed_small))
$(eval $(call PNR_GATE,xbar,small,xbar/mv_crossbar.sv xbar/mv_xbar_slice.sv,on_off_mixed_small))

# the egress netlist was mapped for output 0, so it serves that output only
GATE_RENAMED_egress = $(GATE_DIR)/egress/mv_egress_rtl.sv
$(GATE_DIR)/egress/mv_egress_rtl.sv: rtl/egress/mv_egress.sv
	@mkdir -p $(@D)
	sed 's/^module mv_egress$$/module mv_egress_rtl/' $< > $@

$(eval $(call PNR_GATE,egress,small,egress/mv_egress.sv egress/mv_egress_checker.sv,on_off_mixed_small))

# The units of the input tile are mapped at the layout build with the tile's
# own row 0, and every tile of the switch runs on the netlist. The cases run on
# the rtl of the same build first, so that a failing netlist is told apart from
# a failing case. The second case fills an input past its admission limits,
# flushes an output under load and fences an input after memory errors, which
# the first one at its light load never does.
PNR_GATE_CASE = on_off_mixed_pnr load_paths_pnr

.PHONY: pnr-gate-rtl
pnr-gate-rtl: $(TOPDV_DIR)/pnr/Vmv_switch
	python3 dv/run_tests.py --build-dir $(TOPDV_DIR) --jobs 1 --builds pnr --only $(PNR_GATE_CASE) --timeout 3600

$(eval $(call PNR_GATE,admission,pnr,admission/%,$(PNR_GATE_CASE)))
$(eval $(call PNR_GATE,voq,pnr,voq/%,$(PNR_GATE_CASE)))
$(eval $(call PNR_GATE,weight,pnr,weight/%,$(PNR_GATE_CASE)))

# The cell buffer and reader share one netlist, so the tile itself is copied
# with both replaced. The checks bound to the two units then have no instance.
GATE_RENAMED_cellread = $(GATE_DIR)/cellread/mv_input_tile.sv
$(GATE_DIR)/cellread/mv_input_tile.sv: rtl/top/mv_input_tile.sv dv/gate/cellread/mv_input_tile.sed
	@mkdir -p $(@D)
	sed -f dv/gate/cellread/mv_input_tile.sed $< > $@
	@grep -q 'mv_cellread_netlist #(' $@ && ! grep -q 'mv_cell_buffer u_\|mv_cell_read #(' $@ || \
	  { echo "gate: $@ does not replace the cell buffer and reader"; rm -f $@; exit 1; }

$(eval $(call PNR_GATE,cellread,pnr,top/mv_input_tile.sv,$(PNR_GATE_CASE)))

# The ingress netlist also holds the group table of the switch, so input 0 runs
# its ingress and replicator on the netlist, the other inputs keep the rtl and
# look up on the netlist's peer ports, and the switch's own table is removed.
# Input 0's tile differs from the others, so the switch is verilated flat.
GATE_RENAMED_ingress = $(GATE_DIR)/ingress/mv_switch.sv $(GATE_DIR)/ingress/mv_ingress_tile.sv
GATE_FLAT_ingress = 1
$(GATE_DIR)/ingress/mv_switch.sv: rtl/top/mv_switch.sv dv/gate/ingress/mv_switch.sed
	@mkdir -p $(@D)
	sed -f dv/gate/ingress/mv_switch.sed $< > $@
	@[ $$(grep -c 'mv_ingress_tile #(' $@) -eq 1 ] && ! grep -q 'mv_group_table' $@ || \
	  { echo "gate: $@ does not place the ingress netlist"; rm -f $@; exit 1; }

$(GATE_DIR)/ingress/mv_ingress_tile.sv: rtl/top/mv_input_tile.sv dv/gate/ingress/mv_input_tile.sed
	@mkdir -p $(@D)
	sed -f dv/gate/ingress/mv_input_tile.sed $< > $@
	@[ $$(grep -c '^  end$$' $@) -eq 2 ] && grep -q 'mv_ingress_netlist u_netlist' $@ && \
	  grep -q 'begin : g_replicator' $@ || { echo "gate: $@ does not place the ingress netlist"; rm -f $@; exit 1; }

$(eval $(call PNR_GATE,ingress,pnr,top/mv_switch.sv,$(PNR_GATE_CASE)))

# a block of the layout runs without a gate-level check fails
PNR_GATE_MISSING = $(filter-out $(PNR_GATE_UNITS),$(PNR_BLOCKS))
.PHONY: $(addprefix pnr-gate-,$(PNR_GATE_MISSING))
$(addprefix pnr-gate-,$(PNR_GATE_MISSING)):
	@echo "gate: no gate-level check of $(@:pnr-gate-%=%)"
	@exit 1

.PHONY: pnr-gate-tile
pnr-gate-tile: pnr-gate-rtl $(addprefix pnr-gate-,$(PNR_TILE_UNITS))

pnr-gate: pnr-gate-rtl $(foreach block,$(PNR_BLOCKS),pnr-gate-$(block))
