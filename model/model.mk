# Murphi protocol models (make model, outside CI)

MODEL_BUILD ?= build/model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_RUMUR_FLAGS ?= --quiet --deadlock-detection stuck
# One thread gives the same shortest counterexample on every run
MODEL_VARIANT_FLAGS ?= --threads 1

MODEL_NAMES := ime_chain ime_level_pipe

# Variants clear one rule each and must fail with the given message, or
# must pass where the text is "pass".
# Fields: model, name, constant overrides, expected text (+ for a space,
# / between alternatives).
MODEL_VARIANTS := \
  ime_chain:emit:IN_ORDER_EMIT=false,TAMPER=false:no+false+fault \
  ime_chain:end:END_RECORDS=false,TAMPER=false:root+register+current \
  ime_chain:due:DUE_RECORDS=false:unverified+counter+block+filled \
  ime_chain:pop:POP_OLDER_OR_EQUAL=false,TAMPER=false:every+buffer+empty \
  ime_chain:merged:MERGED_FETCHER_VERI=false,TAMPER=false:never+announced \
  ime_chain:early:EARLY_FILL=false,TAMPER=false:never+waits \
  ime_chain:pin:PIN_SCOPE=0,TAMPER=false:without+its+line \
  ime_chain:pinwait:PIN_SCOPE=1:pass \
  ime_level_pipe:reread:STORE_REREAD=false:version+before+this+chain \
  ime_level_pipe:pin:PIN_APPLY=false:row+freed+while/deadlock \
  ime_level_pipe:yield:SUBMIT_YIELDS=false:node+as+its+chain/deadlock \
  ime_level_pipe:fill:FILL_SEES_MERGE=false:node+as+its+chain/version+before+this+chain \
  ime_level_pipe:pop:POP_SEES_MERGE=false:every+chain+in+it+passed \
  ime_level_pipe:copy:COPY_FOLDS=false:node+as+its+chain/version+before+this+chain \
  ime_level_pipe:mask:FILL_MASK=false:node+as+its+chain/version+before+this+chain \
  ime_level_pipe:beats:CHECK_ON_BEATS=false:version+its+parent+holds \
  ime_level_pipe:wpend:WRITE_PENDING=false:stale+node/current+tree \
  ime_level_pipe:firstread:JOB_FIRST_READ=false:node+as+its+chain

.PHONY: model model-variants

# Build and check one model file: $(1) source, $(2) output name, $(3) flags
define model_check
	rm -f $(MODEL_BUILD)/$(2).rc $(MODEL_BUILD)/$(2).log && \
	built=$$(date +%s) && \
	$(RUMUR) $(MODEL_RUMUR_FLAGS) $(3) --output $(MODEL_BUILD)/$(2).c $(1) && \
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(2) $(MODEL_BUILD)/$(2).c -lpthread && \
	start=$$(date +%s) && \
	{ $(MODEL_BUILD)/$(2) > $(MODEL_BUILD)/$(2).log 2>&1; echo $$? > $(MODEL_BUILD)/$(2).rc; } && \
	echo "$(2): $$(grep -o '[0-9]* states, [0-9]* rules' $(MODEL_BUILD)/$(2).log)," \
	     "built in $$(( start - built )) s, checked in $$(( $$(date +%s) - start )) s"
endef

model:
	@mkdir -p $(MODEL_BUILD)
	@fail=0; \
	for name in $(MODEL_NAMES); do \
	  $(call model_check,model/$$name.m,$$name) || fail=1; \
	  if [ "$$(cat $(MODEL_BUILD)/$$name.rc 2>/dev/null)" != 0 ] || \
	     ! grep -q 'No error found' $(MODEL_BUILD)/$$name.log; then \
	    echo "$$name: FAILED, see $(MODEL_BUILD)/$$name.log"; fail=1; \
	  fi; \
	done; \
	exit $$fail

model-variants:
	@mkdir -p $(MODEL_BUILD)
	@fail=0; \
	for spec in $(MODEL_VARIANTS); do \
	  src=$$(echo "$$spec" | cut -d: -f1); \
	  name=$$src-$$(echo "$$spec" | cut -d: -f2); \
	  sets=$$(echo "$$spec" | cut -d: -f3 | tr ',' ' '); \
	  text=$$(echo "$$spec" | cut -d: -f4 | tr '+/' ' |'); \
	  cp model/$$src.m $(MODEL_BUILD)/$$name.m; \
	  for set in $$sets; do \
	    sed -i "s/^\(  $${set%=*} *: \)[a-z0-9]*;/\1$${set#*=};/" $(MODEL_BUILD)/$$name.m; \
	    grep -q "^  $${set%=*} *: $${set#*=};" $(MODEL_BUILD)/$$name.m || \
	      { echo "$$name: no constant $${set%=*}"; fail=1; }; \
	  done; \
	  $(call model_check,$(MODEL_BUILD)/$$name.m,$$name,$(MODEL_VARIANT_FLAGS)) || fail=1; \
	  if [ "$$text" = pass ]; then \
	    if [ "$$(cat $(MODEL_BUILD)/$$name.rc 2>/dev/null)" != 0 ] || \
	       ! grep -q 'No error found' $(MODEL_BUILD)/$$name.log; then \
	      echo "$$name: expected to pass"; fail=1; \
	    else \
	      echo "$$name: passes as expected"; \
	    fi; \
	  elif [ "$$(cat $(MODEL_BUILD)/$$name.rc 2>/dev/null)" = 0 ] || \
	     ! grep -qE "$$text" $(MODEL_BUILD)/$$name.log; then \
	    echo "$$name: expected a failure with '$$text'"; fail=1; \
	  else \
	    echo "$$name: fails as expected ($$text)"; \
	  fi; \
	done; \
	exit $$fail
