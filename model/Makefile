# Murphi models of the slice protocol and tag pipeline, checked with rumur

RUMUR   ?= rumur
CC      ?= cc
CFLAGS  ?= -O2 -mcx16
TIMEOUT ?= 300

MODEL_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
OUT       ?= $(abspath $(MODEL_DIR)/../build/model)
MODELS    := nb_msg nb_pipe

RUMUR_FLAGS := --deadlock-detection stuttering --pack-state off

.PHONY: all run faults clean
.SECONDARY:

all: run

run: $(MODELS:%=$(OUT)/%)
	@rm -f $(OUT)/summary.txt
	@for m in $(MODELS); do \
	  start=$$(date +%s); \
	  timeout $(TIMEOUT) $(OUT)/$$m > $(OUT)/$$m.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 124 ]; then \
	    echo "$$m: did not complete within $(TIMEOUT) s" | tee -a $(OUT)/summary.txt; exit 1; \
	  fi; \
	  if [ $$rc -ne 0 ] || ! grep -q "No error found" $(OUT)/$$m.log; then \
	    echo "$$m: FAILED, see $(OUT)/$$m.log" | tee -a $(OUT)/summary.txt; \
	    grep -A2 "error trace for the error" $(OUT)/$$m.log; exit 1; \
	  fi; \
	  counts=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, \([0-9]*\) rules fired.*/\1 states, \2 rules/p' $(OUT)/$$m.log); \
	  echo "$$m: no error, $$counts, $$secs s" | tee -a $(OUT)/summary.txt; \
	done

$(OUT)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(OUT)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(OUT)/%: $(OUT)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# Planted faults: model, expected reports (any of a comma-separated list),
# sed expression. Each copy goes to $(OUT)/faults and must fail with one of
# the expected invariants or errors.
F_msg_grant_e_to_sharer     = nb_msg|single writer|/^    else$$/{n;s/t.grant := MESI_S;/t.grant := MESI_E;/}
F_msg_read_skips_wpt        = nb_msg|latest write,stale value|s/!wpt\[l\].valid & NeedsMemRead(l, i)/NeedsMemRead(l, i)/
F_msg_sf_victim_ignores_busy = nb_msg|one live tracker per line|s/return !SfBusy() & !bi\[sf.line\].active;/return !bi[sf.line].active;/
F_msg_wb_clears_presence    = nb_msg|SF never drops a holder|s/^  sf.pres\[c\] := false;$$/  for o: Core do sf.pres[o] := false; end;/
F_msg_pass_without_chain    = nb_msg|one live tracker per line|s/^  if chain\[l\].count = 0 then$$/  if true then/
F_msg_llc_stays_dirty       = nb_msg|one dirty copy|s/^          llc.dirty := false;$$//
F_msg_no_wback              = nb_msg|deadlock|s/^  SendRsp(c, l, false, false, WbbRef(c));$$//
F_msg_grant_stale_upgrade   = nb_msg|UpgradeGrant to a core that is not an upgrading sharer|s/if t.op = OP_UPG & sf.pres\[c\] then/if t.op = OP_UPG \& !sf.excl then/
F_msg_victim_at_tail        = nb_msg|latest write,stale value|s/ChainInsert(victim, PlainRef(K_BI));/ChainAppend(victim, PlainRef(K_BI));/;s/ChainInsert(llc.line, PlainRef(K_VIC));/ChainAppend(llc.line, PlainRef(K_VIC));/
F_msg_writes_out_of_order   = nb_msg|quiet line matches memory and LLC|s/^      if u.mem_write then$$/      if false then/
F_msg_owner_keeps_x         = nb_msg|X owner alone with a clean LLC copy|s/^      sf.excl := false;$$//
F_pipe_grant_e_to_sharer    = nb_pipe|single writer|s/^        trk\[t\].grant := MESI_S;$$/        trk[t].grant := MESI_E;/
F_pipe_read_skips_wpt       = nb_pipe|latest write,stale value|s/need_mem & !trk\[t\].ar_out & !WptHit(l) then/need_mem \& !trk[t].ar_out then/
F_pipe_sf_victim_ignores_busy = nb_pipe|one live tracker per line|s/return exists t: TrkId do trk\[t\].valid & trk\[t\].sf_own end;/return false;/
F_pipe_wb_clears_presence   = nb_pipe|SF never drops a holder|s/^    sf.pres\[c\] := false;$$/    for o: Core do sf.pres[o] := false; end;/
F_pipe_no_set_conflict      = nb_pipe|one live tracker per line|s/^  conflict := SetConflict();$$/  conflict := false;/
F_pipe_llc_stays_dirty      = nb_pipe|one dirty copy|s/^          llc.dirty := false;$$//
F_pipe_retry_never_cleared  = nb_pipe|deadlock|s/^      trk\[u\].retry := false;$$/      trk[u].retry := trk[u].retry;/
F_pipe_no_pin               = nb_pipe|forwarding source gone|s/ & !trk\[t\].mem_write & !Pinned(t);/ \& !trk[t].mem_write;/
F_pipe_victim_at_tail       = nb_pipe|one live tracker per line|s/ChainInsert(victim, bt);/ChainAppend(victim, bt);/
F_pipe_repass_not_rechecked = nb_pipe|one live tracker per line|s/^    if chain\[l\].entry\[0\] != s.trk then$$/    if false then/
F_pipe_p1_always_squashes   = nb_pipe|the slice can always drain|s/^  conflict := SetConflict();$$/  conflict := true;/

FAULT_NAMES := $(patsubst F_%,%,$(filter F_%,$(.VARIABLES)))

faults:
	@mkdir -p $(OUT)/faults
	@rm -f $(OUT)/faults/summary.txt
	@fail=0; for f in $(sort $(FAULT_NAMES)); do \
	  $(MAKE) --no-print-directory -f $(MODEL_DIR)/Makefile OUT=$(OUT) fault-$$f || fail=1; \
	done; exit $$fail

fault-%:
	@spec='$(F_$*)'; model=$${spec%%|*}; rest=$${spec#*|}; \
	expect=$${rest%%|*}; expr=$${rest#*|}; dir=$(OUT)/faults; \
	sed "$$expr" $(MODEL_DIR)/$$model.m > $$dir/$*.m; \
	if cmp -s $(MODEL_DIR)/$$model.m $$dir/$*.m; then \
	  echo "$*: fault not applied" | tee -a $$dir/summary.txt; exit 1; \
	fi; \
	$(RUMUR) $(RUMUR_FLAGS) --output $$dir/$*.c $$dir/$*.m && \
	$(CC) $(CFLAGS) -o $$dir/$* $$dir/$*.c -lpthread || exit 1; \
	timeout $(TIMEOUT) $$dir/$* > $$dir/$*.log 2>&1; rc=$$?; \
	got=$$(grep -A2 "error trace for the error" $$dir/$*.log | sed -n 3p | sed 's/^[[:space:]]*//'); \
	[ -n "$$got" ] || got=$$(grep -m1 "liveness property" $$dir/$*.log | sed 's/^[[:space:]]*//'); \
	if [ $$rc -eq 1 ] && echo "$$got" | grep -qE "$$(echo "$$expect" | tr , '|')"; then \
	  echo "$*: caught, $$got" | tee -a $$dir/summary.txt; \
	else \
	  echo "$*: NOT caught as expected (exit $$rc, $$got)" | tee -a $$dir/summary.txt; exit 1; \
	fi

clean:
	rm -rf $(OUT)
