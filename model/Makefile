BUILD = ../build/model
MODELS = mac_merge frer_pipeline

# deliberate model bugs, applied to copies: each must give a counterexample
PLANTED = mac_merge-no_fragment_count frer_pipeline-no_written_forward \
  frer_pipeline-forward_any_function frer_pipeline-no_duplicate_check mac_merge-no_remainder_check
SED_mac_merge-no_fragment_count = s/| packet.fragment_count != assembly_next_fragment then/then/
SED_mac_merge-no_remainder_check = s/ \& frame_length\[current\] - sent >= MIN_FRAGMENT;/;/
SED_frer_pipeline-no_written_forward = s/if written_stage.valid \& written_stage.func = read_stage.func then/if false then/
SED_frer_pipeline-forward_any_function = s/written_stage.valid \& written_stage.func = read_stage.func/written_stage.valid/
SED_frer_pipeline-no_duplicate_check = s/if !state.history\[SEQ_SPACE - delta\] then/if true then/

.PHONY: all $(MODELS) $(PLANTED)

all: $(MODELS) $(PLANTED)

$(MODELS):
	@mkdir -p $(BUILD)
	@./check_model $@.m $(BUILD)/$@ pass

$(PLANTED):
	@mkdir -p $(BUILD)
	@sed -e '$(SED_$@)' $(firstword $(subst -, ,$@)).m > $(BUILD)/$@.m
	@! cmp -s $(BUILD)/$@.m $(firstword $(subst -, ,$@)).m || { echo "FAIL $@ (pattern not found)"; exit 1; }
	@./check_model $(BUILD)/$@.m $(BUILD)/$@ fail
