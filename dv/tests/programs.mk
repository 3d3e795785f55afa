# ============================================================================
# programs.mk
# Test programs, reference commit logs and memory images
# ============================================================================

RISCV_PREFIX  ?= riscv64-unknown-elf-
ISS           ?= spike
ISS_TIMEOUT   ?= 60
PROGRAM_SRC   := dv/tests/cases
PROGRAM_DIR   := $(BUILD)/programs
PROGRAMS      := $(basename $(notdir $(wildcard $(PROGRAM_SRC)/*.S)))
PROGRAM_FLAGS := -march=rv64gcv -mabi=lp64d -nostdlib -nostartfiles -I$(PROGRAM_SRC) \
                 -T $(PROGRAM_SRC)/link.ld

.PHONY: programs
.SECONDARY:
programs: $(foreach p,$(PROGRAMS),$(PROGRAM_DIR)/$(p).trace $(PROGRAM_DIR)/$(p).img $(PROGRAM_DIR)/$(p).sym)

# ----------------------------------------------------------------------------
# Build and convert
# ----------------------------------------------------------------------------

$(PROGRAM_DIR)/%.elf: $(PROGRAM_SRC)/%.S $(wildcard $(PROGRAM_SRC)/*.h) $(PROGRAM_SRC)/link.ld
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(PROGRAM_FLAGS) $< -o $@

$(PROGRAM_DIR)/%.sym: $(PROGRAM_DIR)/%.elf
	$(RISCV_PREFIX)nm $< > $@

$(PROGRAM_DIR)/%.img: $(PROGRAM_DIR)/%.elf dv/tests/iss_trace.py
	$(RISCV_PREFIX)objcopy -O verilog $< $(PROGRAM_DIR)/$*.hex
	python3 dv/tests/iss_trace.py image $(PROGRAM_DIR)/$*.hex $@

# Memory of the reference simulator for programs that run outside its
# default region
ISS_MEMORY_canonbare   := -m0x80000000:0x80000000,0xfffffffff000:0x1000
ISS_MEMORY_axistraddle := -m0x80000000:0x80000000,0x40000000:0x1000

# The reference simulator stops at the program's store to tohost; the time
# limit only ends a program that never gets there.
$(PROGRAM_DIR)/%.log: $(PROGRAM_DIR)/%.elf
	timeout $(ISS_TIMEOUT) $(ISS) --isa=rv64gcv $(ISS_MEMORY_$*) --log-commits -l --log=$@ $< > /dev/null 2>&1 || \
	  { echo "reference simulator failed on $<"; exit 1; }

$(PROGRAM_DIR)/%.trace: $(PROGRAM_DIR)/%.log $(PROGRAM_DIR)/%.sym dv/tests/iss_trace.py
	python3 dv/tests/iss_trace.py trace $< $(PROGRAM_DIR)/$*.sym $@
