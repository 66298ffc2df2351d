BUILD ?= ../../build/iss
CC := gcc
CFLAGS ?= -O2 -std=c11 -Wall -Wextra

SOURCES := iss_main.c iss_decode.c iss_exec.c iss_replay.c
HEADERS := eel_iss.h

$(BUILD)/eel_iss: $(SOURCES) $(HEADERS)
	mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -o $@ $(SOURCES)

clean:
	rm -f $(BUILD)/eel_iss

.PHONY: clean
