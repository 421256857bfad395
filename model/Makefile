# Model checking of the link protocol and the replay pipeline

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
LIMIT ?= 300

# The link model runs once per scenario, each with its own constants
LINK_RUNS := traffic no_timers repair half_width retrain reset
SET_traffic := -e 's/^  TIMERS: .*/  TIMERS: 1;/'
SET_no_timers := -e 's/^  TIMERS: .*/  TIMERS: 0;/'
SET_repair := -e 's/^  REPAIRS: .*/  REPAIRS: 1;/'
SET_half_width := $(SET_repair) -e 's/^  HALF_WIDTH: .*/  HALF_WIDTH: 1;/'
SET_retrain := -e 's/^  MGMT_RETRAINS: .*/  MGMT_RETRAINS: 1;/'
SET_reset := -e 's/^  RESETS: .*/  RESETS: 1;/'

RUNS := $(addprefix kor_link_,$(LINK_RUNS)) kor_retry_pipe

# Package link: the selective replay model per scenario, and the retry RX pipeline
PLINK_RUNS := replay window retrain reset
PLINK_SET_replay :=
PLINK_SET_window := -e 's/^  WINDOW: .*/  WINDOW: 2;/' -e 's/^  SEQ_MOD: .*/  SEQ_MOD: 4;/' \
  -e 's/^  SEQ_START: .*/  SEQ_START: 2;/'
PLINK_SET_retrain := $(PLINK_SET_window) -e 's/^  RETRAINS: .*/  RETRAINS: 1;/'
PLINK_SET_reset := $(PLINK_SET_window) -e 's/^  RESETS: .*/  RESETS: 1;/'

PLINK_MODELS := $(addprefix kor_plink_replay_,$(PLINK_RUNS)) kor_plink_rx_pipe
RUNS += $(PLINK_MODELS)

# Adapter training handshake, per channel delay in sets of 4 cycles
TRAIN_RUNS := delay_8 delay_16
TRAIN_SET_delay_8 := -e 's/^  DELAY: .*/  DELAY: 8;/'
TRAIN_SET_delay_16 := -e 's/^  DELAY: .*/  DELAY: 16;/'

RUNS += $(addprefix kor_train_,$(TRAIN_RUNS))

.PHONY: all plink train clean
.DELETE_ON_ERROR:
all: $(addprefix $(BUILD)/,$(addsuffix .result,$(RUNS)))
	@cat $^

$(BUILD):
	mkdir -p $@

$(BUILD)/kor_link_%.m: kor_link.m | $(BUILD)
	sed $(SET_$*) $< > $@

$(BUILD)/kor_retry_pipe.m: kor_retry_pipe.m | $(BUILD)
	cp $< $@

plink: $(addprefix $(BUILD)/,$(addsuffix .result,$(PLINK_MODELS)))
	@cat $^

$(BUILD)/kor_plink_replay_%.m: kor_plink_replay.m | $(BUILD)
	sed -e '' $(PLINK_SET_$*) $< > $@

$(BUILD)/kor_plink_rx_pipe.m: kor_plink_rx_pipe.m | $(BUILD)
	cp $< $@

train: $(addprefix $(BUILD)/,$(addsuffix .result,$(addprefix kor_train_,$(TRAIN_RUNS))))
	@cat $^

$(BUILD)/kor_train_%.m: kor_train.m | $(BUILD)
	sed $(TRAIN_SET_$*) $< > $@

# A link that is up and settled never changes again, which rumur would call a
# deadlock. The liveness property fails for any other state the model stops in.
$(BUILD)/kor_train_%.c: RUMUR_FLAGS := --deadlock-detection off

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --quiet $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.verifier: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A run fails on any error, deadlock or liveness failure, and past LIMIT seconds
$(BUILD)/%.result: $(BUILD)/%.verifier
	@start=$$(date +%s); \
	timeout $(LIMIT) $< > $(BUILD)/$*.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ]; then echo "$*: over $(LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	  echo "$*: FAILED, see $(BUILD)/$*.log"; exit 1; fi; \
	states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(BUILD)/$*.log); \
	echo "$*: passed, $$states, $$seconds s" > $@

clean:
	rm -rf $(BUILD)
