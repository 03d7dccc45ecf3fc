# =============================================================================
# model.mk : lint and self-check of the reference model
# =============================================================================

BUILD       ?= build
VERILATOR   ?= verilator
SLANG       ?= slang
PYTHON      ?= python3
MODEL_BUILD := $(BUILD)/model
MODEL_JOBS  ?= 2
MODEL_SRC   := dv/model/dy_model.vlt -f dv/model/dy_model.f dv/model/dy_model_selftest.sv

.PHONY: model-lint model-selftest-build model-selftest model-hevc

model-lint:
	$(VERILATOR) --lint-only -Wall --top-module dy_model_selftest $(MODEL_SRC)
	$(SLANG) -Wextra -Werror --top dy_model_selftest -f dv/model/dy_model.f dv/model/dy_model_selftest.sv

model-selftest-build:
	mkdir -p $(MODEL_BUILD)
	$(VERILATOR) --binary -Wall -j $(MODEL_JOBS) --top-module dy_model_selftest -CFLAGS -O1 \
	  -Mdir $(MODEL_BUILD)/obj_selftest -o selftest $(MODEL_SRC)

model-selftest: model-selftest-build
	$(MODEL_BUILD)/obj_selftest/selftest +cases=dv/tests/cases

# Every picture of the self-check as an H.265 stream through ffmpeg. The run
# that writes the streams is the whole self-check, so make test runs only
# this one.
model-hevc: model-selftest-build
	rm -rf $(MODEL_BUILD)/streams
	mkdir -p $(MODEL_BUILD)/streams
	$(MODEL_BUILD)/obj_selftest/selftest +cases=dv/tests/cases +stream_dir=$(MODEL_BUILD)/streams
	for dump in $(MODEL_BUILD)/streams/*.syn; do \
	  $(PYTHON) dv/model/dy_hevc_stream.py $$dump $${dump%.syn}_rec.yuv || exit 1; \
	done
