# Reference model shared object and its self-test

MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c11 -O2 -Wall -Wextra
MODEL_BUILD := $(BUILD)/model
MODEL_LIB := $(MODEL_BUILD)/libafmodel.so
MODEL_SOURCES := dv/model/af_model.c dv/model/af_model.h sw/af_t2t_regs.h

.PHONY: model test-model-selftest

model: $(MODEL_LIB)

# Several test targets may run in parallel and all need the library, so each build writes its
# own file and renames it into place.
$(MODEL_LIB): $(MODEL_SOURCES)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -shared -fPIC -o $@.$$$$ dv/model/af_model.c -lz && mv -f $@.$$$$ $@

$(MODEL_BUILD)/af_model_selftest: dv/model/af_model_selftest.c $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@.$$$$ dv/model/af_model_selftest.c -L$(MODEL_BUILD) -lafmodel \
	  -Wl,-rpath,$(abspath $(MODEL_BUILD)) -lz && mv -f $@.$$$$ $@

test-model-selftest: $(MODEL_BUILD)/af_model_selftest
	$(MODEL_BUILD)/af_model_selftest > $(MODEL_BUILD)/selftest.log 2>&1 || { cat $(MODEL_BUILD)/selftest.log; exit 1; }
	cat $(MODEL_BUILD)/selftest.log
