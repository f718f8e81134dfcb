BUILD ?= build
VERILATOR_JOBS ?= 2

RAM_TB := dv/tb/ram
RAM_BUILD := $(BUILD)/ram
RAM_SOURCES := $(wildcard rtl/ram/*.v rtl/ram/models/*.v)
RAM_INCLUDES := rtl/include/kb_ram_macros.vh
RAM_VERILATOR := verilator --cc --exe --build --assert -Wall -O2 $(VERILATOR_CFLAGS) +incdir+rtl/include \
	--x-assign unique --x-initial unique -j $(VERILATOR_JOBS)

# $(1) build name, $(2) wrapper, $(3) one port, $(4) depth, $(5) width, $(6) address bits
define ram_build
$(RAM_BUILD)/$(1)/V$(2): $(RAM_SOURCES) $(RAM_INCLUDES) $(RAM_TB)/tb_ram.cpp
	mkdir -p $(RAM_BUILD)/$(1)
	$(RAM_VERILATOR) --top-module $(2) $(RAM_SOURCES) $(RAM_TB)/tb_ram.cpp \
		-GDEPTH=$(4) -GWIDTH=$(5) -GADDR_W=$(6) \
		-CFLAGS "-DT_ONE_PORT=$(3) -DT_DEPTH=$(4) -DT_WIDTH=$(5)" \
		--Mdir $(RAM_BUILD)/$(1) -o V$(2)
RAM_BINARIES += $(RAM_BUILD)/$(1)/V$(2)
endef

# flops, one macro column, several columns, several banks with a part-filled last bank
$(eval $(call ram_build,p_flops,kb_ram_1p,1,64,40,6))
$(eval $(call ram_build,p_data,kb_ram_1p,1,255,510,8))
$(eval $(call ram_build,p_banks,kb_ram_1p,1,600,30,10))
$(eval $(call ram_build,rw_flops,kb_ram_1r1w,0,32,100,5))
$(eval $(call ram_build,rw_syndrome,kb_ram_1r1w,0,192,40,8))
$(eval $(call ram_build,rw_flip,kb_ram_1r1w,0,128,510,7))
$(eval $(call ram_build,rw_banks,kb_ram_1r1w,0,300,70,9))

.PHONY: test-ram
TESTS += test-ram

test-ram: $(RAM_BINARIES)
	@set -e; for binary in $(RAM_BINARIES); do $$binary +verilator+rand+reset+2 +verilator+seed+3; done
