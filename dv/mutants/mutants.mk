# Units whose own tests pass, so their rows of the mutant table must be killed
MUTANT_UNITS ?= bkw_ftq bkw_hist bkw_hist_fold bkw_btb bkw_btb_train bkw_ubtb bkw_s1_dir bkw_bimodal \
  bkw_bim_train bkw_update bkw_pm bkw_pred_pipe bkw_pred_form bkw_sram_1rw bkw_rf_1r1w \
  bkw_reset_sync bkw_tage bkw_tage_train bkw_ftq_snoop bkw_ftq_record bkw_ftq_patch bkw_train_fwd \
  bkw_sc bkw_imli bkw_ind bkw_ras bkw_l2btb bkw_pkg
MUTANT_JOBS ?= 2
MUTANT_TIMEOUT ?= 300
# Wall-clock seconds per equivalence proof of a surviving row, and its partitions run at once
MUTANT_PROOF_TIMEOUT ?= 1800
MUTANT_PROOF_JOBS ?= 1
# Empty for the work tree, or a commit such as HEAD to leave edits in progress out
MUTANT_REVISION ?=
PYTHON ?= python3

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --proof-timeout $(MUTANT_PROOF_TIMEOUT) \
	  --proof-jobs $(MUTANT_PROOF_JOBS) \
	  $(if $(MUTANT_REVISION),--revision $(MUTANT_REVISION)) --units $(MUTANT_UNITS)
