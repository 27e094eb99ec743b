# Equivalence proofs of mutants
#
# make mutant-equiv ID=M027 writes the mutant as a copy of its file in
# $(BUILD)/eqy/ID/gate and runs dv/eqy/ID.eqy on it with eqy. The proof passes
# only when eqy proves every partition.

EQY ?= eqy
EQY_JOBS ?= 2

.PHONY: mutant-equiv

mutant-equiv:
	@[[ -n "$(ID)" && -f dv/eqy/$(ID).eqy ]] || \
	  { echo "FAIL mutant-equiv: no dv/eqy/$(ID).eqy, give ID=Mnnn"; exit 1; }
	@rm -rf $(BUILD)/eqy/$(ID)
	@mkdir -p $(BUILD)/eqy/$(ID)
	@$(PYTHON) dv/eqy/apply_mutant.py $(ID) $(BUILD)/eqy/$(ID)/gate
	@ln -s $(CURDIR) $(BUILD)/eqy/$(ID)/root
	@cd $(BUILD)/eqy/$(ID) && $(EQY) -f -j $(EQY_JOBS) -d work root/dv/eqy/$(ID).eqy | tee eqy.log | \
	  grep --line-buffered -E 'Running strategy|Proved|Could not|ERROR|DONE'; \
	  if [[ -f work/PASS ]]; then echo "PASS mutant-equiv $(ID)"; \
	  else echo "FAIL mutant-equiv $(ID) (log in $(BUILD)/eqy/$(ID)/eqy.log)"; exit 1; fi
