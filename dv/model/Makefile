ROOT := ../..
BUILD ?= $(ROOT)/build/model
CASES := $(ROOT)/dv/tests/cases

CC ?= gcc
CFLAGS_COMMON := -std=c11 -Wall -Wextra -I. -I$(CASES)
CFLAGS_OPT := $(CFLAGS_COMMON) -O2 -fPIC
CFLAGS_SAN := $(CFLAGS_COMMON) -O1 -g -fno-omit-frame-pointer \
	-fsanitize=address,undefined -fno-sanitize-recover=undefined
LIBS := -llz4 -lz

VERILATOR ?= verilator
VERILATOR_ROOT ?= $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
DPI_INCLUDE := -I$(VERILATOR_ROOT)/include/vltstd

MODEL_SOURCES := tmc_model.c detect.c $(CASES)/corpus.c
HEADERS := tmc_model.h detect.h $(CASES)/corpus.h

OPT_OBJECTS := $(addprefix $(BUILD)/opt/,$(notdir $(MODEL_SOURCES:.c=.o)))
SAN_OBJECTS := $(addprefix $(BUILD)/san/,$(notdir $(MODEL_SOURCES:.c=.o)))

vpath %.c . $(CASES)

.PHONY: all lib test detect corpus smoke-verilator clean

all: lib $(BUILD)/san/test_model $(BUILD)/detect_campaign $(BUILD)/corpus_gen

lib: $(BUILD)/libtmc_model.a $(BUILD)/libtmc_model.so

test: $(BUILD)/san/test_model
	$(BUILD)/san/test_model

detect: $(BUILD)/detect_campaign
	$(BUILD)/detect_campaign 20000 1

corpus: $(BUILD)/corpus_gen
	$(BUILD)/corpus_gen $(BUILD)/corpus_4k.bin 512 1 4096

# The waivers cover the shared package, whose parameters and struct fields
# the smoke test mostly leaves unused and which has a field named queue.
smoke-verilator: $(BUILD)/libtmc_model.a
	$(VERILATOR) --binary -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-SYMRSVDWORD \
		--top-module dpi_smoke_tb -Mdir $(BUILD)/smoke -o dpi_smoke \
		$(ROOT)/rtl/tmc_pkg.sv tmc_model_pkg.sv dpi_smoke_tb.sv \
		$(abspath $(BUILD)/libtmc_model.a) -LDFLAGS "$(LIBS)"
	$(BUILD)/smoke/dpi_smoke

$(BUILD)/opt/%.o: %.c $(HEADERS) | $(BUILD)/opt
	$(CC) $(CFLAGS_OPT) -c $< -o $@

$(BUILD)/opt/tmc_dpi.o: tmc_dpi.c $(HEADERS) | $(BUILD)/opt
	$(CC) $(CFLAGS_OPT) $(DPI_INCLUDE) -c $< -o $@

$(BUILD)/san/%.o: %.c $(HEADERS) | $(BUILD)/san
	$(CC) $(CFLAGS_SAN) -c $< -o $@

$(BUILD)/libtmc_model.a: $(OPT_OBJECTS) $(BUILD)/opt/tmc_dpi.o
	$(AR) rcs $@ $^

$(BUILD)/libtmc_model.so: $(OPT_OBJECTS) $(BUILD)/opt/tmc_dpi.o
	$(CC) -shared -o $@ $^ $(LIBS)

$(BUILD)/san/test_model: $(BUILD)/san/test_model.o $(SAN_OBJECTS)
	$(CC) $(CFLAGS_SAN) -o $@ $^ $(LIBS)

$(BUILD)/detect_campaign: $(BUILD)/opt/detect_main.o $(OPT_OBJECTS)
	$(CC) -o $@ $^ $(LIBS)

$(BUILD)/corpus_gen: $(BUILD)/opt/corpus_gen.o $(BUILD)/opt/corpus.o
	$(CC) -o $@ $^

$(BUILD)/opt $(BUILD)/san:
	mkdir -p $@

clean:
	rm -rf $(BUILD)/opt $(BUILD)/san $(BUILD)/smoke $(BUILD)/libtmc_model.a \
		$(BUILD)/libtmc_model.so $(BUILD)/detect_campaign $(BUILD)/corpus_gen \
		$(BUILD)/corpus_4k.bin
