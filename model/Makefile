MODEL_BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
THREADS ?= 4
TIMEOUT ?= 300
RUMUR_FLAGS = --deadlock-detection stuck --colour off

MODELS = commit_messages commit_pipeline mnt_pipeline

# each rule relaxed on its own must give its counterexample:
# model, constant, relaxed value, expected error
# one thread keeps the search order, and so the first error, fixed
VARIANTS = \
  messages-no-hold \
  messages-no-retiring \
  messages-drain-at-commit \
  pipeline-pending-registered \
  pipeline-hold-one \
  pipeline-no-retiring \
  pipeline-drain-at-commit \
  pipeline-default-direct \
  pipeline-last-five \
  network-pending-registered \
  network-no-retiring \
  network-bus-uncounted \
  network-b-at-report \
  network-discard-silent \
  network-bounds-registered \
  network-no-turn \
  network-no-drop

messages-no-hold = commit_messages HOLD_CONTROL false \
  write refused to a region that is not committed
messages-no-retiring = commit_messages RETIRING_STATE false \
  write refused to a region that is not committed
messages-drain-at-commit = commit_messages DRAIN_AT_COMMIT true \
  key samples a region that no commit holds
pipeline-pending-registered = commit_pipeline PENDING_SAME_CYCLE false \
  row lands in a region that is not free
pipeline-hold-one = commit_pipeline HOLD 1 \
  key samples a region that no commit holds
pipeline-no-retiring = commit_pipeline RETIRING_STATE false \
  write refused to a region that is not committed
pipeline-drain-at-commit = commit_pipeline DRAIN_AT_COMMIT true \
  key samples a region that no commit holds
pipeline-default-direct = commit_pipeline DEFAULT_STAGED false \
  key sees a version other than the one current at its acceptance
pipeline-last-five = commit_pipeline LAST 5 \
  key sees an older version than a key accepted before it
network-pending-registered = mnt_pipeline PENDING_SAME_CYCLE false \
  row lands in a region that is not free
network-no-retiring = mnt_pipeline RETIRING_STATE false \
  write refused to a region that is not committed
network-bus-uncounted = mnt_pipeline COMMIT_COUNTS_SENT false \
  row lands in a region that is not free
network-b-at-report = mnt_pipeline B_AFTER_COUNT false \
  commit refused for rows of a burst already answered
network-discard-silent = mnt_pipeline DISCARD_RELEASES false \
  region counts a row that is no longer in flight
network-bounds-registered = mnt_pipeline BOUNDS_SAME_CYCLE false \
  row lands outside the bounds it was accepted for
network-no-turn = mnt_pipeline SCRUB_TURN false \
  scrub entry passed over after its turn
network-no-drop = mnt_pipeline WRITE_BACK_DROP false \
  scrub write-back overwrites a newer image row

.PHONY: all check variants tools clean $(MODELS) $(VARIANTS)

all: check variants

check: $(MODELS)

variants: $(VARIANTS)

tools:
	@command -v $(RUMUR) > /dev/null || \
	  { echo "$(RUMUR) not found (Debian package rumur)"; exit 1; }
	@command -v $(CC) > /dev/null || \
	  { echo "$(CC) not found"; exit 1; }
	@command -v timeout > /dev/null || \
	  { echo "timeout not found"; exit 1; }

$(MODEL_BUILD):
	mkdir -p $@

$(MODELS): tools | $(MODEL_BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --threads $(THREADS) \
	  --output $(MODEL_BUILD)/$@.c $@.m
	$(CC) $(CFLAGS) -o $(MODEL_BUILD)/$@ $(MODEL_BUILD)/$@.c -lpthread
	@start=$$(date +%s); \
	  timeout $(TIMEOUT) $(MODEL_BUILD)/$@ > $(MODEL_BUILD)/$@.log 2>&1; \
	  status=$$?; \
	  end=$$(date +%s); \
	  states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, \([0-9]*\) rules fired.*/\1 states, \2 rules fired/p' \
	    $(MODEL_BUILD)/$@.log); \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$@.log \
	     || [ -z "$$states" ]; then \
	    grep -E 'error|failed|not hit|cover' $(MODEL_BUILD)/$@.log | head -20; \
	    echo "FAIL $@ (see $(MODEL_BUILD)/$@.log)"; exit 1; \
	  fi; \
	  grep -E '^[[:space:]]*cover ' $(MODEL_BUILD)/$@.log | sed 's/^[[:space:]]*/  /'; \
	  echo "PASS $@: $$states, $$((end - start)) s"

$(VARIANTS): tools | $(MODEL_BUILD)
	@set -- $($@); model=$$1; constant=$$2; value=$$3; shift 3; \
	  expected="$$*"; \
	  sed "s/^\(  $$constant : \)[^;]*;/\1$$value;/" $$model.m \
	    > $(MODEL_BUILD)/$@.m; \
	  if cmp -s $$model.m $(MODEL_BUILD)/$@.m; then \
	    echo "FAIL $@: $$constant not found in $$model.m"; exit 1; \
	  fi; \
	  $(RUMUR) $(RUMUR_FLAGS) --threads 1 \
	    --output $(MODEL_BUILD)/$@.c $(MODEL_BUILD)/$@.m \
	    || exit 1; \
	  $(CC) $(CFLAGS) -o $(MODEL_BUILD)/$@ $(MODEL_BUILD)/$@.c -lpthread || exit 1; \
	  timeout $(TIMEOUT) $(MODEL_BUILD)/$@ > $(MODEL_BUILD)/$@.log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ] || [ $$status -eq 124 ] \
	     || ! grep -qF "$$expected" $(MODEL_BUILD)/$@.log; then \
	    grep -E 'error|failed' $(MODEL_BUILD)/$@.log | head -5; \
	    echo "FAIL $@: expected \"$$expected\""; exit 1; \
	  fi; \
	  steps=$$(grep -c '^Rule ' $(MODEL_BUILD)/$@.log); \
	  echo "PASS $@: $$constant = $$value gives \"$$expected\" in $$steps steps"

clean:
	rm -rf $(MODEL_BUILD)
