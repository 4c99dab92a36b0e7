# Reference model library and BER program

CC     = gcc
CFLAGS ?= -O2 -std=c99 -Wall -Wextra -pedantic
BUILD  ?= ../../build/model

MODEL_SRC  := mgw_model.c mgw_sc_model.c mgw_enc_model.c mgw_dm_model.c
MODEL_HDR  := mgw_model.h mgw_sc_model.h mgw_internal.h mgw_dm_model.h

.PHONY: all lib ber ber-dm clean

all: lib ber

lib: $(BUILD)/libmgw_model.so

ber: $(BUILD)/ber

ber-dm: $(BUILD)/ber_dm

$(BUILD):
	mkdir -p $@

$(BUILD)/libmgw_model.so: $(MODEL_SRC) $(MODEL_HDR) | $(BUILD)
	$(CC) $(CFLAGS) -fPIC -shared -o $@ $(MODEL_SRC) -lm

$(BUILD)/ber: ber.c $(MODEL_SRC) $(MODEL_HDR) | $(BUILD)
	$(CC) $(CFLAGS) -o $@ ber.c $(MODEL_SRC) -lm

$(BUILD)/ber_dm: ber_dm.c ber.c $(MODEL_SRC) $(MODEL_HDR) | $(BUILD)
	$(CC) $(CFLAGS) -o $@ ber_dm.c $(MODEL_SRC) -lm

clean:
	rm -f $(BUILD)/libmgw_model.so $(BUILD)/ber $(BUILD)/ber_dm
