# Protocol models

MODEL_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD ?= $(abspath $(MODEL_DIR)/../../build/model)
THREADS ?= 2
RUMUR ?= rumur
CC := cc
CFLAGS := -O2 -mcx16 -pthread

MIGRATE_KINDS := gx_migrate gx_migrate_compress gx_migrate_expand
VERIFIERS := $(foreach k,$(MIGRATE_KINDS),$(k) $(k)_progress) \
  gx_bank_pipe gx_bank_pipe_progress

.PHONY: all migrate migrate_compress migrate_expand bank_pipe clean check_rumur
.SECONDARY:

# Run a verifier and keep its log. It exits non-zero on any error, failed
# property, cover point not hit or deadlock.
define run_verifier
@echo "Checking $(1)"
@start=$$(date +%s); \
$(BUILD)/$(1).verifier > $(BUILD)/$(1).log 2>&1; status=$$?; \
end=$$(date +%s); \
grep -E 'cover .* hit|not hit|error trace|failed|deadlock|states, .* rules fired|No error found' $(BUILD)/$(1).log | sed 's/^[[:space:]]*/  /'; \
if [ $$status -eq 0 ]; then \
  echo "$(1): PASS in $$((end - start)) s"; \
else \
  echo "$(1): FAIL, trace in $(BUILD)/$(1).log"; exit 1; \
fi
endef

all: migrate migrate_compress migrate_expand bank_pipe

migrate: $(BUILD)/gx_migrate.verifier $(BUILD)/gx_migrate_progress.verifier
	$(call run_verifier,gx_migrate)
	$(call run_verifier,gx_migrate_progress)

migrate_compress: $(BUILD)/gx_migrate_compress.verifier $(BUILD)/gx_migrate_compress_progress.verifier
	$(call run_verifier,gx_migrate_compress)
	$(call run_verifier,gx_migrate_compress_progress)

migrate_expand: $(BUILD)/gx_migrate_expand.verifier $(BUILD)/gx_migrate_expand_progress.verifier
	$(call run_verifier,gx_migrate_expand)
	$(call run_verifier,gx_migrate_expand_progress)

bank_pipe: $(BUILD)/gx_bank_pipe.verifier $(BUILD)/gx_bank_pipe_progress.verifier
	$(call run_verifier,gx_bank_pipe)
	$(call run_verifier,gx_bank_pipe_progress)

check_rumur:
	@command -v $(RUMUR) >/dev/null || { echo "FAIL: $(RUMUR) not found (Debian package rumur)"; exit 1; }

# Drop the progress property from the safety runs, because rumur proves it
# only after a second pass over every state.
NO_PROGRESS := -e '/^liveness/,/;$$/d'

# Pick the migration kind of a run and drop the cover points of the others
KIND_PLAIN := -e '/cover "compress/d'
KIND_COMPRESS := -e 's/^\(  KIND:\) KIND_PLAIN;/\1 KIND_COMPRESS;/' \
  -e '/cover "compressed source /d'
KIND_EXPAND := -e 's/^\(  KIND:\) KIND_PLAIN;/\1 KIND_EXPAND;/' \
  -e '/cover "compressing /d' -e '/^-- Cover plain migrations$$/,/^-- Cover end$$/d'
NO_VALUES := -e 's/^\(  VALUES:\) .*;/\1 1;/'

# Leave the restart's abort out of the compressing safety run to keep it
# under five minutes. The progress run keeps it.
NO_RESTART_ABORTS := -e 's/^\(  RESTART_ABORTS:\) true;/\1 false;/' \
  -e '/cover "compressing restart aborts/d'

$(BUILD)/gx_migrate.m: $(MODEL_DIR)/gx_migrate.m
	@mkdir -p $(BUILD)
	sed $(NO_PROGRESS) $(KIND_PLAIN) $< > $@

$(BUILD)/gx_migrate_compress.m: $(MODEL_DIR)/gx_migrate.m
	@mkdir -p $(BUILD)
	sed $(NO_PROGRESS) $(KIND_COMPRESS) $(NO_RESTART_ABORTS) $< > $@

$(BUILD)/gx_migrate_expand.m: $(MODEL_DIR)/gx_migrate.m
	@mkdir -p $(BUILD)
	sed $(NO_PROGRESS) $(KIND_EXPAND) $< > $@

# Leave the aborts out of the pipeline's safety run to keep it under five
# minutes. The progress run keeps them.
$(BUILD)/gx_bank_pipe.m: $(MODEL_DIR)/gx_bank_pipe.m
	@mkdir -p $(BUILD)
	sed -e '/^liveness/,/;$$/d' -e 's/^\(  ABORTS:\) true;/\1 false;/' $< > $@

# Check progress with the data abstracted away
$(BUILD)/gx_migrate_progress.m: $(MODEL_DIR)/gx_migrate.m
	@mkdir -p $(BUILD)
	sed $(NO_VALUES) $(KIND_PLAIN) $< > $@

$(BUILD)/gx_migrate_compress_progress.m: $(MODEL_DIR)/gx_migrate.m
	@mkdir -p $(BUILD)
	sed $(NO_VALUES) $(KIND_COMPRESS) $< > $@

$(BUILD)/gx_migrate_expand_progress.m: $(MODEL_DIR)/gx_migrate.m
	@mkdir -p $(BUILD)
	sed $(NO_VALUES) $(KIND_EXPAND) $< > $@

# Check progress with the frame numbers abstracted away
$(BUILD)/gx_bank_pipe_progress.m: $(MODEL_DIR)/gx_bank_pipe.m
	@mkdir -p $(BUILD)
	sed 's/^\(  VALUES:\) [0-9]*;/\1 1;/' $< > $@

$(BUILD)/%.c: $(BUILD)/%.m | check_rumur
	$(RUMUR) --threads $(THREADS) --output $@ $<

$(BUILD)/%.verifier: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $<

clean:
	rm -f $(foreach v,$(VERIFIERS),$(BUILD)/$(v).m $(BUILD)/$(v).c $(BUILD)/$(v).verifier $(BUILD)/$(v).log)
