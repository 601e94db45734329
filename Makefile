BUILD ?= build
BUILDS := ms s4
TESTS ?=

include tools/tools.mk

.PHONY: check regression lint test coverage coverage-run coverage-report elab synth pnr drc eqcheck gls model formal mutants \
  mutants-equiv clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(BUILDS)) \
  $(addprefix pnr-,$(BUILDS)) $(addprefix drc-,$(BUILDS)) $(addprefix eqcheck-synth-,$(BUILDS)) \
  $(addprefix eqcheck-routed-,$(BUILDS)) $(addprefix gls-,$(BUILDS))

check:
	@bash scripts/check.sh ci

# the checks kept out of make check: mutants, proofs and the whole suite on Verilator with coverage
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

# layout of the netlists that make synth left, every build also after one fails
pnr:
	@status=0; for b in $(BUILDS); do $(MAKE) --no-print-directory pnr-$$b || status=1; done; exit $$status

$(addprefix pnr-,$(BUILDS)): pnr-%:
	$(call PNR_CMD,syn/config_$*.mk,$(BUILD)/pnr/$*)
	python3 scripts/pnr_report.py $(BUILD)/pnr/$*

drc: $(addprefix drc-,$(BUILDS))

$(addprefix drc-,$(BUILDS)): drc-%:
	bash scripts/drc.sh $(BUILD)/pnr/$*/results/6_final.gds ptd_top_$* $(BUILD)/drc/$*

# routed netlists of the layout, % stands for the build
ROUTED ?= $(BUILD)/pnr/%/results/6_final.v

# both netlists of every build against the RTL, also after one fails
eqcheck:
	@status=0; for b in $(BUILDS); do for n in synth routed; do \
	  $(MAKE) --no-print-directory eqcheck-$$n-$$b || status=1; done; done; exit $$status

$(addprefix eqcheck-synth-,$(BUILDS)): eqcheck-synth-%:
	$(call EQUIV_CMD,ptd_top_$*,rtl/ptd_$*.f,$(BUILD)/synth/$*/ptd_top_$*.v,$(BUILD)/synth/$*/stages,$(BUILD)/eqcheck/synth_$*)

$(addprefix eqcheck-routed-,$(BUILDS)): eqcheck-routed-%:
	$(call EQUIV_CMD,ptd_top_$*,rtl/ptd_$*.f,$(subst %,$*,$(ROUTED)),$(BUILD)/synth/$*/stages,$(BUILD)/eqcheck/routed_$*)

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

mutants-equiv:
	tail -n +2 mutants/equivalent.tsv | while IFS='	' read -r id top sources; do \
	  bash scripts/mutants_equiv.sh $(BUILD)/equiv $$id $$top $$sources || exit 1; done
