# MUTATION CHECK
MUTANT_BUILD := build/mutants
MUTANT_JOBS ?= $(JOBS)  # runs at once, each on one core and in under 1.5 GB
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_WAIVERS := 2

.PHONY: mutants

# Each test also runs once on the unchanged tree, because a kill by a test that
# already fails there proves nothing.
# A row passes when its mutant is killed, or when it survives with a waiver in the
# table. Every other outcome fails, a time-out included. A surviving row listed in
# dv/tests/known_failing.txt is named as known failing and counted as failed, and the
# CI summary takes it off the failures as it does for a bench case.
# The baselines of one bench run as one job on the benches of make test, and build
# them first when make test has not. Rows with an eqy proof need no baseline.
# The proofs start first, then the top-level rows, as they take longest.
mutants: export MUTANT_BASE_JOBS := $(JOBS)
mutants:
	@rm -rf $(MUTANT_BUILD)/base-*
	@mkdir -p $(MUTANT_BUILD)
	@{ awk -F'\t' '/^m[0-9]/ { proof = "dv/mutants/" $$1 ".eqy"; \
	    if ((getline line < proof) < 0) print $$8; close(proof) }' $(MUTANT_TABLE) | sort -u \
	    | awk -F: '{ tests[$$1] = tests[$$1] " " $$0 } END { for (bench in tests) print "base" tests[bench] }' \
	    | sort -r; \
	  awk -F'\t' '/^m[0-9]/ { proof = "dv/mutants/" $$1 ".eqy"; \
	    print ((getline line < proof) >= 0 ? 0 : $$8 ~ /^top:/ ? 1 : 2), $$1; close(proof) }' $(MUTANT_TABLE) \
	    | sort -s -n -k 1,1 | cut -d ' ' -f 2; } \
	  | xargs -P $(MUTANT_JOBS) -L 1 dv/mutants/run.sh | tee $(MUTANT_BUILD)/outcomes.txt
	@awk -F'\t' -v waivers=$(MUTANT_WAIVERS) ' \
	  FILENAME ~ /known_failing/ { split($$0, field, " "); known[field[1]] = 1; next } \
	  FILENAME ~ /mutants.tsv/ { if ($$1 ~ /^m[0-9]/) { ids[++rows] = $$1; recorded[$$1] = $$9; test[$$1] = $$8 } next } \
	  { split($$0, field, " "); outcome[field[1]] = field[2] } \
	  END { \
	    for (i = 1; i <= rows; i++) { \
	      id = ids[i]; result = outcome[id]; base = "base-" test[id]; gsub(":", "-", base); \
	      if (result != "equivalent" && outcome[base] != "passed") result = "baseline of " test[id] " not passed"; \
	      if (result == "killed") killed++; \
	      if (result == "equivalent") equivalent++; \
	      if (result == "survived") survived++; \
	      if (result == "survived" && recorded[id] == "waived") waived++; \
	      ok = result == "killed" || result == "equivalent" \
	        || (result == "survived" && recorded[id] == "waived" && waived <= waivers); \
	      if (ok) passed++; else { failed++; printf "%s: %s\n", id, result == "" ? "no result" : result } \
	      if (!ok && result == "survived" && known[id]) { listed++; printf "mutants: %s known failing\n", id } \
	    } \
	    printf "mutants: %d killed, %d proved equivalent, %d survived\n", killed, equivalent, survived; \
	    printf "mutants: %d passed, %d failed\n", passed, failed; \
	    exit (failed > listed) }' dv/tests/known_failing.txt $(MUTANT_TABLE) $(MUTANT_BUILD)/outcomes.txt
