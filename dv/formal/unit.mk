# SymbiYosys proofs at the formal size. make formal runs every proof, FORMAL_JOBS at a time
# and the longest first, and fails unless every one ends PASS. A failed, undecided or
# timed-out proof, or one that cannot run, fails the target.

BUILD ?= build
SBY   ?= sby

FORMAL_OUT     := $(BUILD)/formal
FORMAL_JOBS    ?= 3
# Wall-clock limit of one proof in seconds, above every measured time on a loaded machine
FORMAL_TIMEOUT ?= 900

# Each proof is a .sby file of dv/formal and one of its tasks. A cover task shows that a
# bounded proof's assumptions still let its properties' triggers happen within the bound.
FORMAL_PROOFS := fv_meta_path:checked fv_meta_path:checked_cover fv_tree_level:level1 \
                 fv_tree_level:level2 fv_tree_level:level2_cover fv_release_checked:order \
                 fv_write_reaches_root:prove fv_release_checked:checked \
                 fv_pop_in_order:prove fv_write_reaches_root:cover fv_release_checked:checked_cover \
                 fv_pop_in_order:cover fv_faults_latched:prove fv_faults_latched:cover \
                 fv_drain_bound:prove fv_drain_bound:cover fv_axi_slv_once:prove \
                 fv_axi_slv_once:cover fv_minor_step:prove fv_minor_step:cover \
                 fv_minor_pipe:prove fv_minor_pipe:cover fv_minor_admit:prove fv_minor_admit:cover

.PHONY: formal

formal:
	@rm -rf $(FORMAL_OUT); mkdir -p $(FORMAL_OUT); date +%s > $(FORMAL_OUT)/start
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  'proof={}; file=$${proof%%:*}; task=$${proof##*:}; dir=$(FORMAL_OUT)/$$file.$$task; \
	   start=$$(date +%s); \
	   timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir dv/formal/$$file.sby $$task \
	     > $(FORMAL_OUT)/$$file.$$task.log 2>&1; \
	   echo $$? > $(FORMAL_OUT)/$$file.$$task.rc; \
	   echo $$(( $$(date +%s) - start )) > $(FORMAL_OUT)/$$file.$$task.time'
	@pass=0; fail=0; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$$(echo $$proof | tr : .); \
	  status=$$(cut -d' ' -f1 $(FORMAL_OUT)/$$name/status 2>/dev/null || echo MISSING); \
	  rc=$$(cat $(FORMAL_OUT)/$$name.rc 2>/dev/null || echo missing); \
	  [ "$$rc" = 124 ] && status=TIMEOUT; \
	  echo "formal: $$name $$status ($$(cat $(FORMAL_OUT)/$$name.time 2>/dev/null || echo '?') s)"; \
	  if [ "$$status" = PASS ] && [ "$$rc" = 0 ]; then \
	    pass=$$((pass+1)); \
	  else \
	    fail=$$((fail+1)); grep -E "summary|ERROR|error" $(FORMAL_OUT)/$$name.log | tail -n 8; \
	  fi; \
	done; \
	echo "wall time of make formal: $$(( $$(date +%s) - $$(cat $(FORMAL_OUT)/start) )) s"; \
	echo "$$pass proved, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]
