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

# The netlist test's program (netlist_*.S) is built by its own make target (syn/synth.mk).
SRCS  := $(filter-out $(CASES)/netlist_%,$(wildcard $(CASES)/*.S $(CASES)/*.c))
NAMES := $(sort $(basename $(notdir $(SRCS))))
HEXES := $(addprefix $(OUT)/,$(addsuffix .hex,$(NAMES)))

GSRCS  := $(wildcard $(GEN)/*.S)
GNAMES := $(sort $(basename $(notdir $(GSRCS))))
GHEXES := $(addprefix $(OUT)/,$(addsuffix .hex,$(GNAMES)))

.PHONY: progs gen-progs driver product clean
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

# The driver and the register header, compiled for both cores (RV32EMC and RV32IMAC) and both
# configurations with every warning an error; make lint runs this target.
DRV_SRC   := $(ROOT)/sw/driver/idscp_drv.c
DRV_DEPS  := $(DRV_SRC) $(ROOT)/sw/driver/idscp_drv.h $(ROOT)/sw/include/idscp_regs.h
WARN      := -Wall -Wextra -Werror
DRV_OBJS  := $(addprefix $(OUT)/idscp_drv_,ctrl.o cmp.o ctrl_min.o cmp_min.o)
driver: $(DRV_OBJS)
$(OUT)/idscp_drv_ctrl.o: $(DRV_DEPS) | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CTRL_FLAGS) $(WARN) -c -o $@ $(DRV_SRC)
$(OUT)/idscp_drv_cmp.o: $(DRV_DEPS) | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CMP_FLAGS) $(WARN) -c -o $@ $(DRV_SRC)
$(OUT)/idscp_drv_ctrl_min.o: $(DRV_DEPS) | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CTRL_FLAGS) $(WARN) -DIDSCP_CFG_BRINGUP_MIN -c -o $@ $(DRV_SRC)
$(OUT)/idscp_drv_cmp_min.o: $(DRV_DEPS) | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CMP_FLAGS) $(WARN) -DIDSCP_CFG_BRINGUP_MIN -c -o $@ $(DRV_SRC)

# The product start-up code and linker scripts (sw/crt/idscp_start.S, sw/link/idscp_*.ld),
# linked with the driver into an empty main for each configuration and core.
PRODUCT := $(addprefix $(OUT)/product_,ctrl_server_main.elf ctrl_bringup_min.elf \
             cmp_server_main.elf cmp_bringup_min.elf)
product: $(PRODUCT)
$(OUT)/product_ctrl_%.elf: $(ROOT)/sw/crt/idscp_start.S $(ROOT)/sw/link/idscp_ctrl_%.ld \
    $(ROOT)/sw/crt/idscp_main_min.c $(DRV_DEPS) | $(OUT)
	$(CC) $(COMMON_FLAGS) -march=rv32emc_zicsr_zifencei -mabi=ilp32e $(WARN) \
	  $(if $(findstring bringup,$*),-DIDSCP_CFG_BRINGUP_MIN) -DIDSCP_CTRL \
	  -T $(ROOT)/sw/link/idscp_ctrl_$*.ld -o $@ $(ROOT)/sw/crt/idscp_start.S \
	  $(ROOT)/sw/crt/idscp_main_min.c $(DRV_SRC) $(LIBS)
$(OUT)/product_cmp_%.elf: $(ROOT)/sw/crt/idscp_start.S $(ROOT)/sw/link/idscp_cmp_%.ld \
    $(ROOT)/sw/crt/idscp_main_min.c $(DRV_DEPS) | $(OUT)
	$(CC) $(COMMON_FLAGS) -march=rv32imac_zicsr_zifencei -mabi=ilp32 $(WARN) \
	  $(if $(findstring bringup,$*),-DIDSCP_CFG_BRINGUP_MIN) -DIDSCP_CMP \
	  -T $(ROOT)/sw/link/idscp_cmp_$*.ld -o $@ $(ROOT)/sw/crt/idscp_start.S \
	  $(ROOT)/sw/crt/idscp_main_min.c $(DRV_SRC) $(LIBS)

# Whole-complex programs whose control-core part uses the driver: linked with it, unused
# driver functions dropped (the ITCM of bringup-min is 4 KB).
DRV_CTRL_PROGS := top_demo_ctrl top_integ_ctrl top_ndm_ctrl top_rst_pc_ctrl
$(addprefix $(OUT)/,$(addsuffix .elf,$(DRV_CTRL_PROGS))): $(OUT)/%.elf: $(CASES)/%.c $(DEPS) \
    $(OUT)/top_expected.h $(DRV_DEPS) | $(OUT)
	$(CC) $(COMMON_FLAGS) $(CTRL_FLAGS) -ffunction-sections -Wl,--gc-sections -o $@ $(CRT0) $< \
	  $(DRV_SRC) $(LIBS)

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
