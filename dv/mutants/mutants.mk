# Mutant runs and draws

TABLE := $(or $(MUTANT_TABLE),dv/mutants/mutants.tsv)
OUT   := $(BUILD_DIR)/mutants

# Units of the table, and those whose rows run
# A unit is held back in MUTANT_PENDING until its own tests pass, and its rows then join CI.
TABLE_UNITS    := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ { split($$2, p, "/"); print p[2] }' $(TABLE) | sort -u)
MUTANT_PENDING ?=
MUTANT_UNITS   ?= $(filter-out $(MUTANT_PENDING),$(TABLE_UNITS))

# Rows named in MUTANT_ROWS, or else the rows of those units, proofs first because they take longest
ROWS := $(or $(MUTANT_ROWS),$(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " '$$1 ~ /^m[0-9]+$$/ { split($$2, p, "/"); \
          if (index(units, " " p[2] " ")) print ($$6 ~ /^eqy:/ ? 0 : 1), $$1 }' $(TABLE) \
          | sort -s -k1,1n | cut -d' ' -f2))

# Make each row wait for the clean run of its test
PAIRS := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ && $$6 !~ /^eqy:/ { print $$1 "=" $$6 }' $(TABLE))
$(foreach p,$(PAIRS),$(eval $(OUT)/$(firstword $(subst =, ,$p))/result: $(OUT)/base/$(lastword $(subst =, ,$p))/verdict))

.PHONY: rows tally draw redraw

rows: $(ROWS:%=$(OUT)/%/result)

$(OUT)/base/%/verdict:
	@bash dv/mutants/mutant.sh base $*

$(OUT)/%/result:
	@bash dv/mutants/mutant.sh row $*

tally:
	@[ -z "$(MUTANT_PENDING)" ] || echo "units still to come: $(MUTANT_PENDING)"
	@[ -z "$(filter-out $(MUTANT_UNITS) $(MUTANT_PENDING),$(TABLE_UNITS))" ] \
	  || echo "units not run: $(filter-out $(MUTANT_UNITS) $(MUTANT_PENDING),$(TABLE_UNITS))"
	@bash dv/mutants/mutant.sh tally $(ROWS)

# Draw the 30 lines from the RTL of DRAW_FROM, or one row again from the committed RTL of its unit
DRAW_FROM  ?= 56896e6
DRAW_UNITS := common conflate csr far hazard ingress level ordtab recenter side snap
DRAW_SEED  := gairdner-obe

draw redraw: SHELL := /bin/bash

draw:
	@rm -rf $(OUT)/draw && mkdir -p $(OUT)/draw
	@git archive $(DRAW_FROM) rtl | tar -x -C $(OUT)/draw
	@cd $(OUT)/draw && LC_ALL=C awk -f $(CURDIR)/dv/mutants/candidates.awk \
	  $$(for u in $(DRAW_UNITS); do LC_ALL=C ls rtl/$$u/*.sv; done) >candidates.txt
	@echo "candidates at $(DRAW_FROM): $$(grep -c . $(OUT)/draw/candidates.txt) lines"
	@for kind in control data; do \
	  echo "drawn $$kind lines:"; \
	  grep "^[^:]*:[0-9]*:$$kind:" $(OUT)/draw/candidates.txt | shuf -n 15 --random-source=<(yes $(DRAW_SEED)); \
	done

redraw:
	@[ -n "$(ROW)" ] || { echo "name the row, as in ROW=m04"; exit 1; }
	@unit=$$(awk -F'\t' '$$1 == "$(ROW)" { split($$2, p, "/"); print p[2] }' $(TABLE)); \
	kind=$$(awk -F'\t' '$$1 == "$(ROW)" { print $$5 }' $(TABLE)); \
	[ -n "$$unit" ] || { echo "no row $(ROW) in $(TABLE)"; exit 1; }; \
	rm -rf $(OUT)/redraw && mkdir -p $(OUT)/redraw; \
	git archive HEAD rtl/$$unit | tar -x -C $(OUT)/redraw; \
	cd $(OUT)/redraw && LC_ALL=C awk -f $(CURDIR)/dv/mutants/candidates.awk $$(LC_ALL=C ls rtl/$$unit/*.sv) \
	  | grep "^[^:]*:[0-9]*:$$kind:" \
	  | awk -F'\t' -v row=$(ROW) 'NR == FNR { if ($$1 ~ /^m[0-9]+$$/ && $$1 != row) taken[++n] = $$3; next } \
	      { for (i = 1; i <= n; i++) if (index($$0, taken[i])) next; print }' $(abspath $(TABLE)) - \
	  | shuf -n 1 --random-source=<(yes $(DRAW_SEED)-$(ROW)) \
	  | sed "s/^/$(ROW) $$kind line of $$unit at $$(git -C $(CURDIR) rev-parse --short HEAD): /"
