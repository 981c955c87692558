# Murphi protocol models, run with rumur (make model)

MODEL_DIR := $(BUILD)/model
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODEL_THREADS ?= 2

# name:source:constant overrides, NAME=VALUE separated by commas
# The restart runs take STANDING 1 (standing credit, no return) unless they
# set STANDING=0, which lets the source return credit
MODEL_RUNS := \
  restart_faults:lfa_restart:MAX_SRC_RESETS=0,MAX_DST_RESETS=0,MAX_FAULTS=3 \
  restart_src_reset:lfa_restart:MAX_DST_RESETS=0,MAX_FAULTS=2 \
  restart_dst_reset:lfa_restart:MAX_SRC_RESETS=0,MAX_FAULTS=2 \
  restart_both_resets:lfa_restart:MAX_FAULTS=1 \
  restart_peer_mask:lfa_restart:MAX_SRC_RESETS=0,MAX_DST_RESETS=0,MAX_SRC_OFFS=1,MAX_DST_OFFS=1,MAX_FAULTS=2 \
  restart_mask_window:lfa_restart:REPEAT_IN_WINDOW=1,MAX_SRC_RESETS=0,MAX_DST_RESETS=0,MAX_SRC_OFFS=1,MAX_DST_OFFS=1,MAX_FAULTS=2 \
  restart_reset_window:lfa_restart:REPEAT_IN_WINDOW=1,MAX_DST_RESETS=0,MAX_SRC_OFFS=1,MAX_FAULTS=1 \
  return_faults:lfa_restart:STANDING=0,FIRST_LEN=1,HOST_AHEAD=0,MAX_SRC_RESETS=0,MAX_DST_RESETS=0,MAX_FAULTS=2 \
  return_src_reset:lfa_restart:STANDING=0,FIRST_LEN=1,HOST_AHEAD=0,MAX_DST_RESETS=0,MAX_FAULTS=0 \
  return_dst_reset:lfa_restart:STANDING=0,FIRST_LEN=1,HOST_AHEAD=0,MAX_SRC_RESETS=0,MAX_FAULTS=0 \
  return_peer_mask:lfa_restart:STANDING=0,FIRST_LEN=1,HOST_AHEAD=0,MAX_SRC_RESETS=0,MAX_DST_RESETS=0,MAX_SRC_OFFS=1,MAX_DST_OFFS=1,MAX_FAULTS=0 \
  rob_pipe:lfa_rob_pipe: \
  park_faults:lfa_park:MAX_DOWNS=0,MAX_FAULTS=3,CAP=3,ADP_DATA=2 \
  park_link_down:lfa_park:MAX_DOWNS=1,MAX_FAULTS=0,MAX_REQ=2,SW_DATA=0

# Each of these must fail: they switch off a rule the models led to
MODEL_FINDINGS := \
  no_dst_hold_off:lfa_restart:DST_HOLD_OFF=0,MAX_SRC_RESETS=0,MAX_FAULTS=2 \
  no_epoch_skip:lfa_restart:EPOCH_SKIP=0,MAX_SRC_RESETS=0,MAX_FAULTS=2 \
  no_min_guard:lfa_restart:MIN_GUARD=0,MAX_DST_RESETS=0 \
  old_guard_peer_mask:lfa_restart:MIN_GUARD=0,EPOCH_NEW=0,REPEAT_IN_WINDOW=1,MAX_SRC_RESETS=0,MAX_DST_RESETS=0,MAX_SRC_OFFS=1,MAX_FAULTS=0 \
  no_epoch_new:lfa_restart:EPOCH_NEW=0,REPEAT_IN_WINDOW=1,MAX_SRC_RESETS=0,MAX_DST_RESETS=0,MAX_SRC_OFFS=1 \
  no_return_move:lfa_restart:RETURN_MOVE=0,STANDING=0,FIRST_LEN=1,HOST_AHEAD=0,MAX_SRC_RESETS=0,MAX_DST_RESETS=0,MAX_FAULTS=0 \
  no_return_held:lfa_restart:RETURN_HELD=0,STANDING=0,FIRST_LEN=1,HOST_AHEAD=0,MAX_SRC_RESETS=0,MAX_DST_RESETS=0,MAX_FAULTS=0 \
  no_lost_bypass:lfa_rob_pipe:LOST_BYPASS=0 \
  no_next_bypass:lfa_rob_pipe:NEXT_BYPASS=0 \
  no_wait_answer:lfa_park:WAIT_ANSWER=0,MAX_DOWNS=0 \
  no_rx_unpark_wait:lfa_park:RX_UNPARK_WAIT=0,MAX_DOWNS=0

.PHONY: model model-one model-findings model-finding-one

# Build one verifier: $(1) name, $(2) source, $(3) overrides
define model_build
	mkdir -p $(MODEL_DIR); \
	: > $(MODEL_DIR)/$(1).sed; \
	for kv in $(3); do \
	  printf '%s\n' "s/^\(  $${kv%%=*}:\)[^;]*;/\1 $${kv#*=};/" >> $(MODEL_DIR)/$(1).sed; \
	done; \
	sed -f $(MODEL_DIR)/$(1).sed model/$(2).m > $(MODEL_DIR)/$(1).m; \
	for kv in $(3); do \
	  grep -q "^  $${kv%%=*}: $${kv#*=};" $(MODEL_DIR)/$(1).m || { echo "model: no constant $${kv%%=*} in $(2).m"; exit 1; }; \
	done; \
	$(RUMUR) --quiet --threads $(MODEL_THREADS) --deadlock-detection stuck \
	  --output $(MODEL_DIR)/$(1).c $(MODEL_DIR)/$(1).m; \
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$(1) $(MODEL_DIR)/$(1).c -lpthread
endef

model:
	@set -e; command -v $(RUMUR) >/dev/null || { echo "model: rumur is not installed"; exit 1; }; \
	for run in $(MODEL_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; src=$${rest%%:*}; over=$$(echo "$${rest#*:}" | tr ',' ' '); \
	  $(MAKE) --no-print-directory model-one NAME=$$name SRC=$$src OVER="$$over"; \
	done; \
	echo "model: PASSED"

model-one:
	@set -e; $(call model_build,$(NAME),$(SRC),$(OVER)); \
	start=$$(date +%s); \
	if $(MODEL_DIR)/$(NAME) > $(MODEL_DIR)/$(NAME).log 2>&1 && grep -q "No error found" $(MODEL_DIR)/$(NAME).log; then \
	  echo "model: $(NAME) passed, $$(grep -o '[0-9]* states' $(MODEL_DIR)/$(NAME).log | tail -1), $$(( $$(date +%s) - start )) s"; \
	else \
	  grep -A3 "error trace for" $(MODEL_DIR)/$(NAME).log || tail -5 $(MODEL_DIR)/$(NAME).log; \
	  echo "model: $(NAME) FAILED, see $(MODEL_DIR)/$(NAME).log"; exit 1; \
	fi

model-findings:
	@set -e; command -v $(RUMUR) >/dev/null || { echo "model: rumur is not installed"; exit 1; }; \
	for run in $(MODEL_FINDINGS); do \
	  name=$${run%%:*}; rest=$${run#*:}; src=$${rest%%:*}; over=$$(echo "$${rest#*:}" | tr ',' ' '); \
	  $(MAKE) --no-print-directory model-finding-one NAME=$$name SRC=$$src OVER="$$over"; \
	done; \
	echo "model-findings: PASSED"

model-finding-one:
	@set -e; $(call model_build,$(NAME),$(SRC),$(OVER)); \
	if $(MODEL_DIR)/$(NAME) > $(MODEL_DIR)/$(NAME).log 2>&1; then \
	  echo "model: $(NAME) found no error, but it should"; exit 1; \
	else \
	  echo "model: $(NAME) fails as expected: $$( { grep -A2 'error trace for' $(MODEL_DIR)/$(NAME).log | sed -n '3s/^[[:space:]]*//p'; grep -m1 -o 'liveness property .* violated' $(MODEL_DIR)/$(NAME).log; } | head -1)"; \
	fi
