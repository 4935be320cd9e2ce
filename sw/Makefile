# Idaho-SCP software: test programs, start-up code and driver.
#
#   make -C sw progs      build every program in dv/tests/cases into build/sw/<name>.elf/.hex
#   make -C sw clean
#
# The prefix of a program's name selects the core: ctrl_ (control core, rv32emc/ilp32e),
# cmp_ (compute harts, rv32imac/ilp32), top_ (whole complex: top_<name>_ctrl.* is the
# control-core image and top_<name>_cmp.* the compute image, each built into its own .elf and
# .hex; the top-level testbench loads both). Hex files are objcopy -O verilog, byte addressed.
# The random programs of dv/gen (build/gen/ctrl_rand_<seed>.S, cmp_rand_<seed>.S) are
# generated and built by the same target.

ROOT    := $(abspath ..)
CASES   := $(ROOT)/dv/tests/cases
OUT     := $(ROOT)/build/sw
GEN     ?= $(ROOT)/build/gen

CROSS   ?= riscv64-unknown-elf-
CC      := $(CROSS)gcc
OBJCOPY := $(CROSS)objcopy
OBJDUMP := $(CROSS)objdump
PYTHON  ?= python3

COMMON_FLAGS := -static -nostdlib -nostartfiles -ffreestanding -fno-builtin -O2 -g \
                -mcmodel=medany -mno-relax -I$(ROOT)/sw/lib -I$(ROOT)/sw/include \
                -I$(ROOT)/sw/driver -I$(OUT) -I$(CASES) -MMD -MP
CTRL_FLAGS   := -march=rv32emc_zicsr_zifencei -mabi=ilp32e -DIDSCP_CTRL \
                -T $(ROOT)/sw/link/ctrl.ld
CMP_FLAGS    := -march=rv32imac_zicsr_zifencei -mabi=ilp32 -DIDSCP_CMP \
                -T $(ROOT)/sw/link/cmp.ld
CRT0         := $(ROOT)/sw/crt/crt0.S
LIBS         := -lgcc -Wl,--no-warn-rwx-segments

SRCS  := $(wildcard $(CASES)/*.S $(CASES)/*.c)
NAMES := $(sort $(basename $(notdir $(SRCS))))
HEXES := $(addprefix $(OUT)/,$(addsuffix .hex,$(NAMES)))

GSRCS  := $(wildcard $(GEN)/*.S)
GNAMES := $(sort $(basename $(notdir $(GSRCS))))
GHEXES := $(addprefix $(OUT)/,$(addsuffix .hex,$(GNAMES)))

.PHONY: progs gen-progs driver clean
# progs also writes the random programs of dv/gen (fixed seeds) and builds them.
progs: $(HEXES)
	$(PYTHON) $(ROOT)/dv/gen/gen_rand.py --out $(GEN)
	$(MAKE) --no-print-directory gen-progs
gen-progs: $(GHEXES)

$(OUT):
	mkdir -p $@

# Expected CRC32 results, computed independently with Python's zlib at build time.
$(OUT)/crc32_expected.h: $(ROOT)/sw/lib/gen_crc32_expected.py | $(OUT)
	$(PYTHON) $< > $@

DEPS := $(CRT0) $(ROOT)/sw/lib/idscp_test.h $(ROOT)/sw/link/ctrl.ld $(ROOT)/sw/link/cmp.ld \
        $(OUT)/crc32_expected.h

define prog_rules
$(OUT)/ctrl_%.elf: $(1)/ctrl_%.$(2) $(DEPS) | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CTRL_FLAGS) -o $$@ $(CRT0) $$< $(LIBS)
$(OUT)/cmp_%.elf: $(1)/cmp_%.$(2) $(DEPS) | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CMP_FLAGS) -o $$@ $(CRT0) $$< $(LIBS)
endef
$(eval $(call prog_rules,$(CASES),S))
$(eval $(call prog_rules,$(CASES),c))
$(eval $(call prog_rules,$(GEN),S))

$(OUT)/%.hex: $(OUT)/%.elf
	$(OBJCOPY) -O verilog $< $@
	$(OBJDUMP) -d $< > $(@:.hex=.dis)

# The driver, compiled for both cores (a check that it builds against the register header).
driver: $(OUT)/idscp_drv_ctrl.o $(OUT)/idscp_drv_cmp.o
$(OUT)/idscp_drv_ctrl.o: $(ROOT)/sw/driver/idscp_drv.c $(ROOT)/sw/driver/idscp_drv.h | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CTRL_FLAGS) -c -o $@ $<
$(OUT)/idscp_drv_cmp.o: $(ROOT)/sw/driver/idscp_drv.c $(ROOT)/sw/driver/idscp_drv.h | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CMP_FLAGS) -c -o $@ $<

.SECONDARY:

-include $(wildcard $(OUT)/*.d)

clean:
	rm -rf $(OUT)

# Whole-complex programs in two images: dv/tests/cases/top_<name>_ctrl.c (control core) and
# top_<name>_cmp.c (compute harts), each built on its own. These patterns have shorter stems
# than top_%, so make prefers them for these names.
$(OUT)/top_expected.h: $(CASES)/top_expected.py | $(OUT)
	$(PYTHON) $< > $@
$(OUT)/top_%_ctrl.elf: $(CASES)/top_%_ctrl.c $(DEPS) $(OUT)/top_expected.h | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CTRL_FLAGS) -o $@ $(CRT0) $< $(LIBS)
$(OUT)/top_%_cmp.elf: $(CASES)/top_%_cmp.c $(DEPS) $(OUT)/top_expected.h | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CMP_FLAGS) -o $@ $(CRT0) $< $(LIBS)
