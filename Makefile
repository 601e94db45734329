BUILD ?= build
BUILDS := ms s4
TESTS ?=

include tools/tools.mk

.PHONY: check lint test elab synth model formal mutants mutants-equiv clean $(addprefix lint-,$(BUILDS)) \
  $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(BUILDS))

check:
	@bash scripts/check.sh

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module ptd_top_$* -f rtl/ptd_$*.f rtl/lint.vlt
	slang --top ptd_top_$* -f rtl/ptd_$*.f --error-limit 20 -Werror

test:
	bash dv/run_suite.sh $(BUILD)/test "$(SIMULATORS)" $(TESTS)

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call ELAB_CMD,ptd_top_$*,rtl/ptd_$*.f)

# every build is synthesized and reported, also after one fails
synth:
	@status=0; for b in $(BUILDS); do $(MAKE) --no-print-directory synth-$$b || status=1; done; exit $$status

$(addprefix synth-,$(BUILDS)): synth-%:
	$(call SYNTH_CMD,ptd_top_$*,rtl/ptd_$*.f,$(BUILD)/synth/$*)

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
