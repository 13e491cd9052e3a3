# ============================================================================
# Makefile : Murphi models of the node, AXI5 NI and link controller
# ============================================================================

BUILD      ?= ../../build/murphi
RUMUR      ?= rumur
CC         ?= cc
CFLAGS     := -O2 -mcx16
THREADS    ?= 2
TIME_LIMIT ?= 300

# The long mixed runs of the AXI5 NI model are kept out of make model. They
# get more threads and a memory limit for a shared machine, and a run that
# reaches the limit fails.
FULL_THREADS    ?= 3
FULL_MEMORY     ?= 10737418240
FULL_TIME_LIMIT ?= 14400

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run is model.config. The config sets constants of the model, and a
# mutant config clears one rule of the protocol and must fail with the
# message given for it.

HBL_PASS_RUNS := hbl_link.base \
                 hbl_pipeline.base \
                 hbl_training.base \
                 hbl_training.retries2 \
                 hbl_training.lossless \
                 hbl_training.one_loss \
                 hbl_training.one_loss_same

# Copies without a rule that was taken for speed alone. They must pass, and
# stay out of make model to keep it short.
HBL_VARIANT_RUNS := hbl_link.no_resume_rewind \
                    hbl_training.map_only \
                    hbl_training.silent_down \
                    hbl_training.old_copy

HBL_FAIL_RUNS := hbl_link.short_flit_bound \
                 hbl_link.short_credit_bound \
                 hbl_pipeline.short_bound \
                 hbl_link.credit_delta \
                 hbl_link.no_replay_timer \
                 hbl_link.training_resets_counts \
                 hbl_pipeline.slot_from_seq \
                 hbl_pipeline.rewind_before_ack \
                 hbl_pipeline.send_behind_ack \
                 hbl_pipeline.send_after_rewind \
                 hbl_training.bad_copy \
                 hbl_training.any_attempt \
                 hbl_training.reset_on_active \
                 hbl_training.ungated_trigger \
                 hbl_training.no_half_tie \
                 hbl_training.no_rejoin \
                 hbl_training.always_rejoin \
                 hbl_training.rejoin_after_give_up \
                 hbl_training.down_on_newer \
                 hbl_training.down_on_newer_retries \
                 hbl_training.no_fail_from_down

PASS_RUNS := epoch_barrier.base \
             drain_pipeline.mesh221 \
             drain_pipeline.mesh411 \
             axi_order.reads \
             axi_order.writes \
             axi_order.mixed \
             axi_order.few_tags \
             axi_pipeline.base \
             $(HBL_PASS_RUNS)

FAIL_RUNS := epoch_barrier.drop_not_boundary \
             epoch_barrier.no_output_stage \
             epoch_barrier.no_open_packet \
             epoch_barrier.no_credits \
             epoch_barrier.no_hold \
             drain_pipeline.no_equalize \
             axi_order.chain_by_number \
             axi_order.no_hazard_wait \
             axi_order.no_fixed_wait \
             axi_order.any_order_cut \
             axi_pipeline.no_hazard_bypass \
             axi_pipeline.no_done_bypass \
             $(HBL_FAIL_RUNS)

SET = -e 's/^\(  $(1) *: *\)[^;]*;/\1$(2);/'

# Training runs without a loss budget never count a lost message
NO_LOSS = -e '/^cover "both active after a lost/,/^$$/d'

config.base              :=
config.mesh221           := $(call SET,MX,2) $(call SET,MY,2) $(call SET,MZ,1)
config.mesh411           := $(call SET,MX,4) $(call SET,MY,1) $(call SET,MZ,1)
config.drop_not_boundary := $(call SET,DROP_IS_BOUNDARY,false)
config.no_output_stage   := $(call SET,IDLE_HAS_OUTPUT_STAGE,false)
config.no_open_packet    := $(call SET,IDLE_HAS_OPEN_PACKET,false)
config.no_credits        := $(call SET,IDLE_HAS_CREDITS,false)
config.no_hold           := $(call SET,HOLD_PENDING_CHANGE,false)
config.no_equalize       := $(config.mesh221) $(call SET,EQUALIZE,false) \
                            -e 's/^  (bit(partial_q, 0)/  true | (bit(partial_q, 0)/'

config.reads             := $(call SET,USE_WRITES,false)
config.writes            := $(call SET,USE_READS,false)
config.mixed             := $(call SET,NUM_IDS,1) $(call SET,NUM_PAGES,1) \
                            $(call SET,NUM_COMPLETERS,1) $(call SET,NUM_TAGS,2) \
                            $(call SET,BUDGET,3)
config.mixed_tags        := $(call SET,NUM_IDS,1) $(call SET,NUM_PAGES,1) \
                            $(call SET,NUM_COMPLETERS,1)
config.mixed_ids         := $(call SET,NUM_PAGES,1) $(call SET,NUM_COMPLETERS,1) \
                            $(call SET,NUM_TAGS,2) $(call SET,BUDGET,3)
config.mixed_full        :=
config.few_tags          := $(config.reads) $(call SET,NUM_TAGS,2) \
                            $(call SET,NUM_ENTRIES,1)
config.chain_by_number   := $(config.reads) $(call SET,CHAIN_BY_NUMBER,true)
config.no_hazard_wait    := $(config.writes) $(call SET,HAZARD_WAIT,false)
config.no_fixed_wait     := $(config.writes) $(call SET,FIXED_WAIT,false)
config.any_order_cut     := $(config.few_tags) $(call SET,IN_ORDER_CUT,false)
config.no_hazard_bypass  := $(call SET,HAZARD_BYPASS,false)
config.no_done_bypass    := $(call SET,DONE_BYPASS,false)

config.no_resume_rewind       := $(call SET,REWIND_ON_RESUME,false)
config.short_flit_bound       := $(call SET,FLIT_BOUND,TIMEOUT + 3)
config.short_credit_bound     := $(call SET,CREDIT_BOUND,2)
config.short_bound            := $(call SET,BOUND,TIMEOUT + 3)
config.credit_delta           := $(call SET,CREDIT_RUNNING,false)
config.no_replay_timer        := $(call SET,REPLAY_TIMER,false)
config.training_resets_counts := $(call SET,TRAINING_KEEPS,false)
config.slot_from_seq          := $(call SET,SLOT_POINTERS,false)
config.rewind_before_ack      := $(call SET,REWIND_AFTER_ACK,false)
config.send_behind_ack        := $(call SET,SEND_FOLLOWS_ACK,false)
config.send_after_rewind      := $(call SET,REWIND_BEATS_SEND,false)
config.map_only               := $(call SET,MAP_WITH_READY,false) $(NO_LOSS)
config.bad_copy               := $(call SET,CHECK_COPIES,false)
config.any_attempt            := $(call SET,CHECK_ATTEMPT,false)
config.silent_down            := $(call SET,ANNOUNCE_DOWN,false) $(NO_LOSS) \
                                 -e '/^cover "a down half/,/^$$/d'
config.reset_on_active        := $(call SET,RESET_ON_GOOD_FRAME,false)
config.ungated_trigger        := $(call SET,GATE_ERRORS,false)
config.retries2               := $(call SET,RETRIES,2) $(call SET,ERROR_TRIGGERS,false) \
                                 $(call SET,ACTIVE_REQUEST,false) $(call SET,ONE_DOWN_REQUEST,false) \
                                 -e '/^cover "error triggers reach/,/^$$/d' $(NO_LOSS)
config.old_copy               := $(call SET,STEP_ON_OLD_COPY,true) $(NO_LOSS)
config.no_half_tie            := $(call SET,NEWER_AT_HALF,false)
without_losses                := $(call SET,LOSSLESS,true) $(call SET,ERROR_TRIGGERS,false) \
                                 $(call SET,DOWN_REQUEST,true) $(call SET,START_FLAGS,true) \
                                 -e '/^cover "failed steps reach/,/^$$/d' \
                                 -e '/^cover "error triggers reach/,/^$$/d' \
                                 -e '/^cover "an active half timed out/,/^$$/d'
config.lossless               := $(without_losses) $(NO_LOSS) \
                                 -e '/^cover "a down half failed/,/^$$/d'
config.one_loss               := $(without_losses) $(call SET,LOST_MESSAGES,1) $(call SET,RETRIES,2)
config.no_fail_from_down      := $(config.one_loss) $(call SET,FAIL_FROM_DOWN,false)
config.one_loss_same          := $(without_losses) $(call SET,LOST_MESSAGES,1) \
                                 $(call SET,START_FLAGS,false) \
                                 -e 's/placed ? second : first)/first)/' \
                                 -e '/^cover "both training with attempts exactly/,/^$$/d'
config.no_rejoin              := $(config.lossless) $(call SET,JOIN_FROM_DOWN,false) \
                                 $(call SET,RESTART_ON_NEWER_DOWN,false) \
                                 $(call SET,FAIL_FROM_DOWN,false) \
                                 -e 's/placed ? second : first)/first)/'
config.always_rejoin          := $(call SET,JOIN_NEEDS_REQUEST,false)
config.rejoin_after_give_up   := $(call SET,GIVE_UP_CLEARS_REJOIN,false)
config.down_on_newer          := $(config.lossless) $(call SET,RESTART_ON_NEWER_DOWN,false)
config.down_on_newer_retries  := $(call SET,RESTART_ON_NEWER_DOWN,false)

expect.drop_not_boundary := liveness property "drain confirmed" violated
expect.no_output_stage   := invariant "drained only when the old set is empty" failed
expect.no_open_packet    := invariant "drained only when the old set is empty" failed
expect.no_credits        := invariant "drained only when the old set is empty" failed
expect.no_hold           := change applied before the drain was confirmed
expect.no_equalize       := invariant "drained only after the old set is empty" failed
expect.chain_by_number   := invariant "a waiting record has an earlier record of its ID" failed
expect.no_hazard_wait    := same-ID device or overlapping access overtook an earlier one
expect.no_fixed_wait     := FIXED write part overtook the earlier part
expect.any_order_cut     := deadlock
expect.no_hazard_bypass  := request may leave before a conflicting one is answered
expect.no_done_bypass    := invariant "a record waits exactly while an earlier record of its ID lives" failed

expect.short_flit_bound       := a waiting flit was not delivered in time
expect.short_credit_bound     := an owed credit did not reach node A in time
expect.short_bound            := a waiting flit was not delivered in time
expect.credit_delta           := credits of a good frame differ from the credits returned
expect.no_replay_timer        := a waiting flit was not delivered in time
expect.training_resets_counts := credits of a good frame differ from the credits returned
expect.slot_from_seq          := invariant "every held entry holds the flit of its number" failed
expect.rewind_before_ack      := invariant "send pointer between the oldest and the write pointer" failed
expect.send_behind_ack        := invariant "send pointer between the oldest and the write pointer" failed
expect.send_after_rewind      := a waiting flit was not delivered in time
expect.bad_copy               := peer active in an attempt never joined
expect.any_attempt            := invariant "at most FAIL_BOUND failed steps between retrain requests or good frames" failed
expect.reset_on_active        := invariant "at most FAIL_BOUND failed steps between retrain requests or good frames" failed
expect.ungated_trigger        := invariant "at most TRIGGER_BOUND error triggers between good frames" failed
expect.no_half_tie            := invariant "halves in different attempts agree which one is newer" failed
expect.no_rejoin              := deadlock
expect.always_rejoin          := invariant "at most FAIL_BOUND failed steps between retrain requests or good frames" failed
expect.rejoin_after_give_up   := invariant "at most FAIL_BOUND failed steps between retrain requests or good frames" failed
expect.down_on_newer          := deadlock
expect.down_on_newer_retries  := invariant "at most FAIL_BOUND failed steps between retrain requests or good frames" failed
expect.no_fail_from_down      := deadlock

deadlock.epoch_barrier  := stuttering
deadlock.drain_pipeline := stuck
deadlock.axi_order      := stuck
deadlock.axi_pipeline   := stuck
deadlock.hbl_link       := stuck
deadlock.hbl_pipeline   := stuck
deadlock.hbl_training   := stuttering

model  = $(firstword $(subst ., ,$(1)))
config = $(lastword $(subst ., ,$(1)))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: all clean hbl hbl-variants mixed-large mixed-full
.SECONDARY:
.SECONDEXPANSION:

# Each verifier already runs THREADS threads
.NOTPARALLEL:

all: $(PASS_RUNS:%=$(BUILD)/%.pass) $(FAIL_RUNS:%=$(BUILD)/%.fail)
	@echo "$(words $(PASS_RUNS)) models passed, $(words $(FAIL_RUNS)) copies failed as expected"

# The link controller's runs alone
hbl: $(HBL_PASS_RUNS:%=$(BUILD)/%.pass) $(HBL_FAIL_RUNS:%=$(BUILD)/%.fail)
	@echo "$(words $(HBL_PASS_RUNS)) link controller models passed, $(words $(HBL_FAIL_RUNS)) copies failed as expected"

hbl-variants: $(HBL_VARIANT_RUNS:%=$(BUILD)/%.pass)

# A failing copy runs one thread, so that the first error found, which
# the expected message names, does not depend on thread timing
$(HBL_FAIL_RUNS:%=$(BUILD)/%.c): override THREADS = 1

LONG_RUNS := axi_order.mixed_tags axi_order.mixed_ids axi_order.mixed_full

mixed-large: $(BUILD)/axi_order.mixed_tags.pass $(BUILD)/axi_order.mixed_ids.pass
mixed-full: $(BUILD)/axi_order.mixed_full.pass

$(LONG_RUNS:%=$(BUILD)/%.c):    THREADS    = $(FULL_THREADS)
$(LONG_RUNS:%=$(BUILD)/%.pass): TIME_LIMIT = $(FULL_TIME_LIMIT)
$(LONG_RUNS:%=$(BUILD)/%.pass): RUN_LIMIT  = prlimit --as=$(FULL_MEMORY)

# The base config is shared by every model
$(BUILD)/hbl_training.base.m: config.base = $(NO_LOSS)

# A run's copy of its model depends on this file too, which holds its config
$(BUILD)/%.m: $$(call model,$$*).m Makefile | $(BUILD)
	sed -e '1s/^//' $(config.$(call config,$*)) $< > $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --threads $(THREADS) \
	  --deadlock-detection $(deadlock.$(call model,$*)) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# The verifier exits 0 only when it found no error and every cover was hit
$(BUILD)/%.pass: $(BUILD)/%.bin
	@rm -f $@
	@status=0; timeout $(TIME_LIMIT) $(RUN_LIMIT) $< \
	  > $(BUILD)/$*.log 2>&1 || status=$$?; \
	grep "states, " $(BUILD)/$*.log | sed 's/^[[:space:]]*/$*: /'; \
	if [ $$status -ne 0 ]; then \
	  echo "FAIL $*: exit $$status, see $(BUILD)/$*.log"; exit 1; fi; \
	grep -q "No error found" $(BUILD)/$*.log || { echo "FAIL $*: no result"; exit 1; }; \
	grep -q "^[[:space:]]*[1-9][0-9]* states, " $(BUILD)/$*.log || \
	  { echo "FAIL $*: no state explored"; exit 1; }
	@touch $@

$(BUILD)/%.fail: $(BUILD)/%.bin
	@rm -f $@
	@status=0; timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1 || status=$$?; \
	if [ $$status -ne 1 ]; then \
	  echo "FAIL $*: mutant copy exited $$status"; exit 1; fi; \
	grep -q '$(expect.$(call config,$*))' $(BUILD)/$*.log || \
	  { echo "FAIL $*: expected '$(expect.$(call config,$*))'"; exit 1; }; \
	echo "$*: failed as expected ($(expect.$(call config,$*)))"
	@touch $@

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
