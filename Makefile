BUILD ?= build
BUILDS := ms s4
TESTS ?=

include tools/tools.mk

.PHONY: check regression lint test coverage coverage-run coverage-report elab synth pnr drc eqcheck gls model formal mutants \
  mutants-equiv clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(BUILDS)) \
  $(addprefix synth-hier-,$(BUILDS)) \
  $(addprefix pnr-,$(BUILDS)) $(addprefix drc-,$(BUILDS)) $(addprefix eqcheck-units-,$(BUILDS)) \
  $(addprefix eqcheck-routed-,$(BUILDS)) $(addprefix gls-,$(BUILDS))

check:
	@bash scripts/check.sh ci

# the checks kept out of make check: proofs and the whole suite on Verilator with coverage
regression:
	@bash scripts/check.sh regression

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module ptd_top_$* -f rtl/ptd_$*.f rtl/lint.vlt
	slang --top ptd_top_$* -f rtl/ptd_$*.f --error-limit 20 -Werror

# SIMULATORS=ci is the set of make check, SIMULATORS=all runs every test on both simulators
test:
	bash dv/run_suite.sh $(BUILD)/test "$(if $(filter all,$(SIMULATORS)),$(ALL_SIMULATORS),$(SIMULATORS))" $(TESTS)

# every test on Verilator with coverage, then the merged report; the report runs also after a failed test
coverage:
	@status=0; $(MAKE) --no-print-directory coverage-run || status=1; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

coverage-run:
	SIM_COVERAGE=1 bash dv/run_suite.sh $(BUILD)/coverage verilator $(TESTS)

coverage-report:
	python3 scripts/coverage.py $(BUILD)/coverage $(TESTS)

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call ELAB_CMD,ptd_top_$*,rtl/ptd_$*.f)

# every build is synthesized and reported, also after one fails
synth:
	@status=0; for b in $(BUILDS); do $(MAKE) --no-print-directory synth-$$b || status=1; done; exit $$status

$(addprefix synth-,$(BUILDS)): synth-%:
	$(call SYNTH_CMD,ptd_top_$*,rtl/ptd_$*.f,$(BUILD)/synth/$*)

# units of the equivalence check: every module that a top or ptd_link_core places, and the submodules that
# split the retry transmitter, the receive buffer and the AXI4 subordinate into jobs that finish
EQ_UNITS := ptd_reset_sync ptd_lane_tx ptd_lane_rx ptd_sb_engine ptd_link_fsm ptd_retry_tx ptd_retry_rx \
  ptd_tx_arbiter ptd_flit_packer ptd_flit_unpacker ptd_rx_vc_buffer ptd_regs ptd_axis_tx ptd_axis_rx \
  ptd_replay_buffer ptd_scrubber ptd_crc32 ptd_secded_enc ptd_secded_dec ptd_secded_fix ptd_ram_1p ptd_ram_2p
EQ_UNITS_ms := $(EQ_UNITS) ptd_axi_sub ptd_axi_mgr ptd_axi_sub_req ptd_axi_sub_rsp ptd_axi_sub_stage \
  ptd_axi_sub_queue ptd_axi_sub_tracker
EQ_UNITS_s4 := $(EQ_UNITS)

# synthesis with the units kept whole, for the equivalence check alone
$(addprefix synth-hier-,$(BUILDS)): synth-hier-%:
	$(call SYNTH_HIER_CMD,ptd_top_$*,rtl/ptd_$*.f,$(BUILD)/synth_hier/$*,$(EQ_UNITS_$*))

# layout of the netlists that make synth left, every build also after one fails
pnr:
	@status=0; for b in $(BUILDS); do $(MAKE) --no-print-directory pnr-$$b || status=1; done; exit $$status

$(addprefix pnr-,$(BUILDS)): pnr-%:
	$(call PNR_CMD,syn/config_$*.mk,$(BUILD)/pnr/$*)
	python3 scripts/pnr_report.py $(BUILD)/pnr/$*

# every build also after one fails, one after the other, since each takes the whole machine
drc:
	@status=0; for b in $(BUILDS); do $(MAKE) --no-print-directory drc-$$b || status=1; done; exit $$status

$(addprefix drc-,$(BUILDS)): drc-%:
	bash scripts/drc.sh $(BUILD)/pnr/$*/results/6_final.gds ptd_top_$* $(BUILD)/drc/$*

# routed netlists of the layout, % stands for the build
ROUTED ?= $(BUILD)/pnr/%/results/6_final.v

# every build unit by unit on a fresh netlist with the units kept, and the routed netlist of every build
# against its synthesized netlist, also after one fails; a missing routed netlist fails
eqcheck:
	@status=0; for b in $(BUILDS); do \
	  $(MAKE) --no-print-directory synth-hier-$$b eqcheck-units-$$b || status=1; \
	  $(MAKE) --no-print-directory eqcheck-routed-$$b || status=1; \
	done; exit $$status

$(addprefix eqcheck-units-,$(BUILDS)): eqcheck-units-%:
	$(call EQUIV_UNITS_CMD,ptd_top_$*,rtl/ptd_$*.f,$(BUILD)/synth_hier/$*/ptd_top_$*.v,-,$(BUILD)/eqcheck/units_$*,$(EQ_UNITS_$*))

$(addprefix eqcheck-routed-,$(BUILDS)): eqcheck-routed-%:
	$(call EQUIV_CMD,ptd_top_$*,$(BUILD)/synth/$*/ptd_top_$*.v,$(subst %,$*,$(ROUTED)),-,$(BUILD)/eqcheck/routed_$*)

# one top-level test of every build on its synthesized netlist
gls:
	@status=0; for b in $(BUILDS); do $(MAKE) --no-print-directory gls-$$b || status=1; done; exit $$status

$(addprefix gls-,$(BUILDS)): gls-%:
	$(call NETLIST_SIM_CMD,tests/netlist/top_reset_first_$*.test,$(BUILD)/synth/$*/ptd_top_$*.v,$(BUILD)/gls/$*)

model:
	bash model/run.sh $(BUILD)/model

formal:
	bash scripts/formal.sh $(BUILD)/formal $(PROOFS)

clean:
	rm -rf $(BUILD)

mutants:
	bash scripts/mutants_run.sh $(BUILD)/mutants

# IDS="M64 ..." proves those rows alone
mutants-equiv:
	tail -n +2 mutants/equivalent.tsv | while IFS='	' read -r id top sources context; do \
	  [ -z "$(IDS)" ] || echo " $(IDS) " | grep -q " $$id " || continue; \
	  bash scripts/mutants_equiv.sh $${context:+-c $$context} $(BUILD)/equiv $$id $$top $$sources || exit 1; done
