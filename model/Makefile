# Protocol models

RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIME_LIMIT ?= 300
BUILD_DIR := ../build/model

CHECK := MODEL_BUILD_DIR=$(BUILD_DIR) RUMUR=$(RUMUR) MODEL_CC=$(MODEL_CC) \
	MODEL_CFLAGS="$(MODEL_CFLAGS)" MODEL_TIME_LIMIT=$(MODEL_TIME_LIMIT) \
	sh ./check_model.sh

# The fabric has no built-in deadlock check because a stalled best-effort
# consumer may hold every cell; its liveness properties cover progress.
FABRIC_OPTIONS := --deadlock-detection off

# Counterexample runs use one thread so that each trace is a shortest one.
TRACE_OPTIONS := --threads 1

NO_ROTATION := s/ROTATE_SEQUENCE : true;/ROTATE_SEQUENCE : false;/

MODELS := fabric fabric_depth1 frer frer_two_streams
COUNTEREXAMPLES := fabric_source_credit fabric_one_packet_per_source \
	frer_no_forwarding frer_forward_from_compute \
	frer_forward_from_compute_and_write frer_walker_outside

.PHONY: all models counterexamples clean $(MODELS) $(COUNTEREXAMPLES)

all: models counterexamples
	@echo "model: all $(words $(MODELS) $(COUNTEREXAMPLES)) configurations gave their expected result"

models: $(MODELS)

counterexamples: $(COUNTEREXAMPLES)

# Specified design

fabric:
	@$(CHECK) $@ fabric.m pass "$(FABRIC_OPTIONS)"

fabric_depth1:
	@$(CHECK) $@ fabric.m pass "$(FABRIC_OPTIONS)" \
		's/FIFO_DEPTH : 2;/FIFO_DEPTH : 1;/'

frer:
	@$(CHECK) $@ frer.m pass ""

# Two contexts and the walker still fill the three pipeline stages with
# requests of either stream, which is what this run is for.
frer_two_streams:
	@$(CHECK) $@ frer.m pass "" \
		's/STREAM_COUNT : 1;/STREAM_COUNT : 2;/' \
		's/CONTEXT_COUNT : 4;/CONTEXT_COUNT : 2;/' \
		's/SEQ_SPACE : 8;/SEQ_SPACE : 4;/' \
		's/HISTORY_MAX : 4;/HISTORY_MAX : 2;/' \
		's/REGISTER_ACCESS : true;/REGISTER_ACCESS : false;/'

# Rejected alternatives, each of which must still fail

fabric_source_credit:
	@$(CHECK) $@ fabric.m "flit arrives at a full sink FIFO" \
		"$(FABRIC_OPTIONS) $(TRACE_OPTIONS)" \
		's/SHARED_CREDIT : true;/SHARED_CREDIT : false;/'

fabric_one_packet_per_source:
	@$(CHECK) $@ fabric.m \
		'liveness property "scheduled traffic drains past a stalled best-effort consumer" violated' \
		"$(FABRIC_OPTIONS)" \
		's/VC_INTERLEAVE : true;/VC_INTERLEAVE : false;/'

frer_no_forwarding:
	@$(CHECK) $@ frer.m "sequence number passes twice within the history" \
		"$(TRACE_OPTIONS)" \
		's/FORWARD_DEPTH : 3;/FORWARD_DEPTH : 0;/' '$(NO_ROTATION)'

frer_forward_from_compute:
	@$(CHECK) $@ frer.m "sequence number passes twice within the history" \
		"$(TRACE_OPTIONS)" \
		's/FORWARD_DEPTH : 3;/FORWARD_DEPTH : 1;/' '$(NO_ROTATION)'

frer_forward_from_compute_and_write:
	@$(CHECK) $@ frer.m "sequence number passes twice within the history" \
		"$(TRACE_OPTIONS)" \
		's/FORWARD_DEPTH : 3;/FORWARD_DEPTH : 2;/' '$(NO_ROTATION)'

frer_walker_outside:
	@$(CHECK) $@ frer.m "stream reset before its timeout expired" \
		"$(TRACE_OPTIONS)" \
		's/WALKER_IN_PIPELINE : true;/WALKER_IN_PIPELINE : false;/' '$(NO_ROTATION)'

clean:
	rm -rf $(BUILD_DIR)
