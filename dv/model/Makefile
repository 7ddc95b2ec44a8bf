# Replay and reconstruction models

MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(MODEL_DIR)/../..)
BUILD := $(ROOT)/build/model

RUMUR := rumur
RUMUR_FLAGS := --deadlock-detection stuck --quiet
CC := gcc
CFLAGS := -std=c11 -O2 -mcx16
LDLIBS := -lpthread
TIME_LIMIT := 300
SUDO := $(if $(filter 0,$(shell id -u)),,sudo)

# Configurations that must pass
PASS := link_errors link_hold link_outage link_cover pipe pipe_pause

link_errors_SOURCE := link_replay.m
link_errors_SET := TX_WINDOW=3 RX_HOLD=1 FLITS=5 ERRORS=3 EARLY_TIMEOUTS=2 OUTAGES=0

link_hold_SOURCE := link_replay.m
link_hold_SET := TX_WINDOW=4 RX_HOLD=2 FLITS=6 ERRORS=3 EARLY_TIMEOUTS=1 OUTAGES=0

link_outage_SOURCE := link_replay.m
link_outage_SET := TX_WINDOW=4 RX_HOLD=2 FLITS=6 ERRORS=1 EARLY_TIMEOUTS=1 OUTAGES=1 SHORT_OUTAGE_FLITS=4

link_cover_SOURCE := link_replay.m
link_cover_SET := TX_WINDOW=3 RX_HOLD=1 FLITS=6 ERRORS=2 EARLY_TIMEOUTS=0 OUTAGES=0

pipe_SOURCE := rebuild_pipe.m
pipe_SET := NAKS=1 PAUSES=1

pipe_pause_SOURCE := rebuild_pipe.m
pipe_pause_SET := NAKS=0 PAUSES=4

# Rejected rules, each of which must fail with its own message
FAIL := link_goback_retired link_goback_replaced link_goback_supersedes \
        link_cover_until_ack link_cover_crossed \
        link_reseed_long link_reseed_always \
        pipe_plan_window pipe_window_plus_one pipe_no_window_retest \
        pipe_no_duplicate_retest pipe_ack_no_wait \
        pipe_no_bypass pipe_pause_no_reserve pipe_three_slots

link_goback_retired_SOURCE := link_replay.m
link_goback_retired_SET := $(link_errors_SET) GOBACK_OPEN_UNTIL_NEW=false
link_goback_retired_EXPECT := classified as a timeout replay

link_goback_replaced_SOURCE := link_replay.m
link_goback_replaced_SET := $(link_hold_SET) GOBACK_MERGE=false
link_goback_replaced_EXPECT := classified as a timeout replay

link_goback_supersedes_SOURCE := link_replay.m
link_goback_supersedes_SET := $(link_errors_SET) GOBACK_SUPERSEDES_SEL=true
link_goback_supersedes_EXPECT := paired with the wrong kind of NAK

link_cover_until_ack_SOURCE := link_replay.m
link_cover_until_ack_SET := $(link_cover_SET) COVER_RULE=1
link_cover_until_ack_EXPECT := lost gap for a first copy that a NAK dropped

link_cover_crossed_SOURCE := link_replay.m
link_cover_crossed_SET := $(link_hold_SET) CHECK_CROSSED_NAK=true
link_cover_crossed_EXPECT := lost gap for a first copy that a NAK dropped

link_reseed_long_SOURCE := link_replay.m
link_reseed_long_SET := $(link_outage_SET) OUTAGE_RULE=1
link_reseed_long_EXPECT := delivered a flit out of order or twice

link_reseed_always_SOURCE := link_replay.m
link_reseed_always_SET := $(link_outage_SET) OUTAGE_RULE=2
link_reseed_always_EXPECT := delivered a flit out of order or twice

pipe_plan_window_SOURCE := rebuild_pipe.m
pipe_plan_window_SET := WRITE_SPAN=1
pipe_plan_window_EXPECT := never written (lost)

pipe_window_plus_one_SOURCE := rebuild_pipe.m
pipe_window_plus_one_SET := WRITE_SPAN=2
pipe_window_plus_one_EXPECT := never written (lost)

pipe_no_window_retest_SOURCE := rebuild_pipe.m
pipe_no_window_retest_SET := RETEST_WINDOW=false
pipe_no_window_retest_EXPECT := held flits stay ahead of the release pointer

pipe_no_duplicate_retest_SOURCE := rebuild_pipe.m
pipe_no_duplicate_retest_SET := RETEST_DUPLICATE=false
pipe_no_duplicate_retest_EXPECT := second copy bound to a held sequence

pipe_ack_no_wait_SOURCE := rebuild_pipe.m
pipe_ack_no_wait_SET := ACK_GAP_WAITS=false
pipe_ack_no_wait_EXPECT := gap declared for a good flit still in the pipeline

pipe_no_bypass_SOURCE := rebuild_pipe.m
pipe_no_bypass_SET := TABLE_BYPASS=false
pipe_no_bypass_EXPECT := matcher read a stale table entry

pipe_pause_no_reserve_SOURCE := rebuild_pipe.m
pipe_pause_no_reserve_SET := $(pipe_pause_SET) PAUSE_RESERVE=0
pipe_pause_no_reserve_EXPECT := never written (lost)

pipe_three_slots_SOURCE := rebuild_pipe.m
pipe_three_slots_SET := SLOTS=3
pipe_three_slots_EXPECT := never written (lost)

.PHONY: all pass fail rumur clean
.SECONDARY:
.SECONDEXPANSION:

all: pass fail

pass: $(PASS:%=$(BUILD)/%.pass)

fail: $(FAIL:%=$(BUILD)/%.fail)

rumur:
	@command -v $(RUMUR) >/dev/null 2>&1 || { \
	  echo "model: installing rumur"; \
	  $(SUDO) apt-get install -y rumur || { $(SUDO) apt-get update && $(SUDO) apt-get install -y rumur; }; }

# Write the configured model and make sure every setting took
$(BUILD)/%.m: $(MODEL_DIR)/$$($$*_SOURCE) $(MODEL_DIR)/Makefile | rumur
	@mkdir -p $(BUILD)
	@sed -e '' $(foreach s,$($*_SET),-e 's/^  $(word 1,$(subst =, ,$(s))): .*;/  $(word 1,$(subst =, ,$(s))): $(word 2,$(subst =, ,$(s)));/') $< > $@
	@for s in $($*_SET); do \
	  grep -q "^  $${s%%=*}: $${s#*=};" $@ || { echo "model $*: no constant for $$s"; rm -f $@; exit 1; }; \
	done

# Search rejected rules on one thread, so that the first counterexample is always the same
$(FAIL:%=$(BUILD)/%.c): RUMUR_FLAGS += --threads 1

$(BUILD)/%.c: $(BUILD)/%.m
	@echo "model $*: generating the checker"
	@$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	@$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

# Run a configuration that must pass
$(BUILD)/%.pass: $(BUILD)/%.bin
	@echo "model $*: running (limit $(TIME_LIMIT) s)"
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	states=$$(grep -A2 'State Space Explored' $(BUILD)/$*.log | tail -1 | sed 's/^[[:space:]]*//'); \
	if [ $$rc -eq 0 ]; then \
	  echo "model $*: pass, $$states ($$seconds s wall)"; \
	  echo "$$states ($$seconds s wall)" > $@; \
	else \
	  if [ $$rc -eq 124 ]; then echo "model $*: FAIL, ran past $(TIME_LIMIT) s"; \
	  else grep -m3 -E 'failed|not hit|deadlock' $(BUILD)/$*.log; echo "model $*: FAIL, see $(BUILD)/$*.log"; fi; \
	  exit 1; \
	fi

# Run a rejected rule, which must fail with the expected check
$(BUILD)/%.fail: $(BUILD)/%.bin
	@echo "model $*: running rejected rule, expecting: $($*_EXPECT)"
	@rm -f $@
	@timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 1 ] && grep -qF '$($*_EXPECT)' $(BUILD)/$*.log; then \
	  echo "model $*: counterexample found as expected"; \
	  grep -m1 -F '$($*_EXPECT)' $(BUILD)/$*.log > $@; \
	else \
	  echo "model $*: FAIL, the expected counterexample was not found (exit $$rc), see $(BUILD)/$*.log"; \
	  exit 1; \
	fi

clean:
	rm -rf $(BUILD)
