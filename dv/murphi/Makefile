# ============================================================================
# Makefile  Build and run the Murphi protocol models
# ============================================================================

MODELS := cbuf_msg
BUILD  ?= ../../build/murphi
RUMUR  ?= rumur
CFLAGS ?= -O2 -mcx16
# Seconds a model may run before it counts as failed
LIMIT  ?= 300

.PHONY: all clean $(MODELS)
.SECONDARY:

all: $(MODELS)

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	$(RUMUR) $< --output $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A model passes only when it finishes in time and reports no error.
$(MODELS): %: $(BUILD)/%
	@timeout $(LIMIT) $< > $(BUILD)/$@.log 2>&1; status=$$?; \
	  tail -n 4 $(BUILD)/$@.log; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$@.log; then \
	    echo "model $@: FAILED (exit $$status), see $(BUILD)/$@.log"; exit 1; \
	  fi
	@echo "model $@: clean"

clean:
	rm -rf $(BUILD)
