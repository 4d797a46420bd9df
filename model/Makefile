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

# the FILL held in place at compare instead of retried, which the checker must reject: once with
# every check, once with the data checks alone
HOLD := cht_pipe_hold cht_pipe_hold_data

.PHONY: all as-written broken clean $(MODELS) $(HOLD)

all: $(MODELS)

# translate, compile and run one model: name, source
define run_model
	@command -v $(RUMUR) >/dev/null || { echo "$(RUMUR) not found"; exit 1; }
	@mkdir -p $(BUILD)
	$(RUMUR) --threads $(THREADS) --deadlock-detection stuck --output $(BUILD)/$(1).c $(2)
	$(CC) -O2 -mcx16 -o $(BUILD)/$(1) $(BUILD)/$(1).c -lpthread
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $(BUILD)/$(1) > $(BUILD)/$(1).log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -E 'states, .* rules fired' $(BUILD)/$(1).log | sed 's/^[[:space:]]*/$(1): /'; \
	echo "$(1): wall time $$((end - start)) s"; \
	if [ $$rc -eq 124 ]; then echo "$(1): ran past $(TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$(1).log; then \
	  grep -E 'failed|deadlock|undefined|not hit|error\(s\) found' $(BUILD)/$(1).log | head -5; \
	  echo "$(1): FAIL, see $(BUILD)/$(1).log"; exit 1; \
	fi; \
	echo "$(1): pass"
endef

$(MODELS):
	$(call run_model,$@,$@.m)

# expected to fail
cht_pipe_hold: cht_pipe.m
	@mkdir -p $(BUILD)
	sed -E 's/^(  FILL_RETRY: )true;/\1false;/' cht_pipe.m > $(BUILD)/$@.m
	@grep -q '^  FILL_RETRY: false;' $(BUILD)/$@.m || { echo "$@: FILL_RETRY not found"; exit 1; }
	$(call run_model,$@,$(BUILD)/$@.m)

# expected to fail; the stage and ownership checks are taken out
cht_pipe_hold_data: cht_pipe.m
	@mkdir -p $(BUILD)
	sed -E 's/^(  FILL_RETRY: )true;/\1false;/; s/^( *)assert same_row/\1-- assert same_row/; s/^(invariant "a (memory miss has no cached copy|line has at most one owner in the array and the MSHR file)")$$/\1 true |/' \
	  cht_pipe.m > $(BUILD)/$@.m
	@[ $$(grep -cE '^  FILL_RETRY: false;|-- assert same_row|" true [|]$$' $(BUILD)/$@.m) -eq 5 ] || { echo "$@: edits not applied"; exit 1; }
	$(call run_model,$@,$(BUILD)/$@.m)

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
	$(call broken_variant,pipe_no_retry,cht_pipe,s/if p5.op = O_FILL & FILL_RETRY & writes_row\(p6\) then/if false then/,decide stage misses)
	$(call broken_variant,pipe_retry_tag_only,cht_pipe,s/return a.valid & \(a.wr_tag \| a.wr_state\);/return a.valid \& a.wr_tag;/,stage misses a tag or state write)
	$(call broken_variant,pipe_retry_any_slot,cht_pipe,s/RETRY_SLOT: true/RETRY_SLOT: false/,retried again on its second pass)
	$(call broken_variant,pipe_retry_no_slot_hold,cht_pipe,s/RETRY_HOLD: true/RETRY_HOLD: false/,ready FILL issues within)

clean:
	rm -rf $(BUILD)
