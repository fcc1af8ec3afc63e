# ============================================================================
# eqy.mk
# Equivalence proofs of the surviving mutants
# ============================================================================

EQY_MAKEFILE := $(lastword $(MAKEFILE_LIST))
EQY_REPO := $(abspath $(dir $(EQY_MAKEFILE))../..)
EQY_MUTANTS := $(sort $(foreach config,$(wildcard $(EQY_REPO)/formal/eqy/m*.eqy), \
  $(firstword $(subst _, ,$(basename $(notdir $(config)))))))

.PHONY: mutants-eqy $(addprefix eqy-,$(EQY_MUTANTS))

# One mutant, every proof of it
$(addprefix eqy-,$(EQY_MUTANTS)): eqy-%:
	@cd $(EQY_REPO) && scripts/mutants_eqy.sh $*

# Every proof, one line each, failing if any is not proved
mutants-eqy:
	@cd $(EQY_REPO) && failed=0; \
	for id in $(EQY_MUTANTS); do scripts/mutants_eqy.sh $$id || failed=1; done; \
	test $$failed -eq 0
