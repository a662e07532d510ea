MODEL_DIR := $(BUILD)/murphi
MODELS    := seq_messages seq_pipeline

.PHONY: model-run
model-run: $(MODELS:%=$(MODEL_DIR)/%.log)

$(MODEL_DIR)/%.c: dv/murphi/%.m
	@mkdir -p $(MODEL_DIR)
	rumur --deadlock-detection stuck --output $@ $<

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

# The log is kept only when the verifier reports no error.
$(MODEL_DIR)/%.log: $(MODEL_DIR)/%.bin
	$< > $@.tmp 2>&1 || { tail -n 60 $@.tmp; exit 1; }
	grep -q "No error found" $@.tmp
	grep -A2 "State Space Explored" $@.tmp
	mv $@.tmp $@
