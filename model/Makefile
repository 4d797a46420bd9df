BUILD := $(abspath $(CURDIR)/../build/model)
RUMUR ?= rumur
CC ?= gcc
THREADS ?= 4
TIMEOUT ?= 300
MODELS := cht_msg cht_pipe
comma := ,

# each entry: variant name, model, constant to flip, message the checker must report (alternatives
# separated by +)
AS_WRITTEN := \
  msg_late_announce:cht_msg:ANNOUNCE_AT_DECISION:memory.read.issued.while.a.writeback \
  pipe_late_announce:cht_pipe:ANNOUNCE_STAGE6:memory.read.issued.while.a.writeback \
  pipe_no_withhold:cht_pipe:FILL_WITHHOLD:FILL.decides.with.a.target.not.served+partial.write.merges.into.an.entry

.PHONY: all as-written broken clean $(MODELS)

all: $(MODELS)

$(MODELS):
	@command -v $(RUMUR) >/dev/null || { echo "$(RUMUR) not found"; exit 1; }
	@mkdir -p $(BUILD)
	$(RUMUR) --threads $(THREADS) --deadlock-detection stuck --output $(BUILD)/$@.c $@.m
	$(CC) -O2 -mcx16 -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -E 'states, .* rules fired' $(BUILD)/$@.log | sed 's/^[[:space:]]*/$@: /'; \
	echo "$@: wall time $$((end - start)) s"; \
	if [ $$rc -eq 124 ]; then echo "$@: ran past $(TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$@.log; then \
	  grep -E 'failed|deadlock|undefined|error' $(BUILD)/$@.log | head -5; \
	  echo "$@: FAIL, see $(BUILD)/$@.log"; exit 1; \
	fi; \
	echo "$@: pass"

# the design as first written; each variant must reproduce its counterexample
as-written:
	@command -v $(RUMUR) >/dev/null || { echo "$(RUMUR) not found"; exit 1; }
	@mkdir -p $(BUILD)
	@for v in $(AS_WRITTEN); do \
	  name=$${v%%:*}; rest=$${v#*:}; model=$${rest%%:*}; rest=$${rest#*:}; \
	  const=$${rest%%:*}; msg=$$(echo $${rest#*:} | tr .+ ' |'); \
	  sed -E "s/^(  $$const: )(true|false);/\1FLIP_\2;/; s/FLIP_true/false/; s/FLIP_false/true/" \
	    $$model.m > $(BUILD)/aw_$$name.m; \
	  $(RUMUR) --quiet --threads 1 --deadlock-detection stuck --output $(BUILD)/aw_$$name.c $(BUILD)/aw_$$name.m || exit 1; \
	  $(CC) -O2 -mcx16 -o $(BUILD)/aw_$$name $(BUILD)/aw_$$name.c -lpthread || exit 1; \
	  timeout $(TIMEOUT) $(BUILD)/aw_$$name > $(BUILD)/aw_$$name.log 2>&1; \
	  if found=$$(grep -oE "$$msg" $(BUILD)/aw_$$name.log | head -1) && [ -n "$$found" ]; then \
	    echo "$$name: counterexample reproduced ($$found)"; \
	  else \
	    echo "$$name: FAIL, counterexample not found"; exit 1; \
	  fi; \
	done

# one rule broken per variant; the checker must report the fault named
define broken_variant
	@sed -E '$(3)' $(2).m > $(BUILD)/br_$(1).m
	@$(RUMUR) --quiet --threads $(THREADS) --deadlock-detection stuck --output $(BUILD)/br_$(1).c $(BUILD)/br_$(1).m
	@$(CC) -O2 -mcx16 -o $(BUILD)/br_$(1) $(BUILD)/br_$(1).c -lpthread
	@timeout $(TIMEOUT) $(BUILD)/br_$(1) > $(BUILD)/br_$(1).log 2>&1; \
	if grep -qE '$(4)' $(BUILD)/br_$(1).log; then echo "$(1): caught"; \
	else echo "$(1): FAIL, not caught"; exit 1; fi
endef

broken:
	@command -v $(RUMUR) >/dev/null || { echo "$(RUMUR) not found"; exit 1; }
	@mkdir -p $(BUILD)
	$(call broken_variant,msg_no_wait_tail,cht_msg,s/if wtail\[l\] != MSHRS then/if false then/,deadlock|liveness property)
	$(call broken_variant,msg_merge_filling,cht_msg,s/ent\[e\]\.st = MISS \| ent\[e\]\.st = READY \| ent\[e\]\.st = FILLQ/ent[e].st = FILLING | &/,Assertion failed|invariant .* failed)
	$(call broken_variant,msg_probe_clean,cht_msg,s/ent\[e\].dirty := way.dirty;/ent[e].dirty := false;/,the last write survives|partial write merges into a stale line)
	$(call broken_variant,msg_no_hazard,cht_msg,s/if wb\[w\].line = ent\[e\].line then return true/if false then return true/,memory read issued while)
	$(call broken_variant,msg_no_domain_guard,cht_msg,s/^ *& !queued_elsewhere.*$$//,leave in request order)
	$(call broken_variant,msg_probe_blind,cht_msg,s/if holds_old\(ent\[e\].line\) then/if false then/,at most one owner|a memory miss has no cached copy|last write)
	$(call broken_variant,pipe_no_bubble,cht_pipe,s/FILL_BUBBLE: true/FILL_BUBBLE: false/,tag bank read in the cycle)
	$(call broken_variant,pipe_no_stage6_tag,cht_pipe,s/if p6.valid & p6.wr_tag then row.tag/if false then row.tag/,compare stage misses)
	$(call broken_variant,pipe_no_stage7_state,cht_pipe,s/elsif p7.valid & p7.wr_state then/elsif false then/,compare stage misses)
	$(call broken_variant,pipe_no_decision_forward,cht_pipe,s/if act.valid & act.wr_tag then row.tag/if false then row.tag/,compare stage misses)
	$(call broken_variant,pipe_no_wait_tail,cht_pipe,s/if view.tail != MSHRS then/if false then/,deadlock|liveness property)
	$(call broken_variant,pipe_no_same_edge_set,cht_pipe,s/\| w = set_now &/| false \&/,memory read issued while)
	$(call broken_variant,pipe_withhold_new_only,cht_pipe,s/if p.op = O_NEW \| p.op = O_REPLAY then/if p.op = O_NEW then/,target not served|partial write merges)
	$(call broken_variant,pipe_withhold_compare_only,cht_pipe,s/holds_line\(p3$(comma) ent\[e\]\.line\) \| //; s/ *\| holds_line\(p5$(comma) ent\[e\]\.line\);/;/,partial write merges|target not served)
	$(call broken_variant,pipe_no_last_withhold,cht_pipe,s/LAST_WITHHOLD: true/LAST_WITHHOLD: false/,deadlock|liveness property)

clean:
	rm -rf $(BUILD)
