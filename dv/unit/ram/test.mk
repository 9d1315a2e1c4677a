RAM_FILES := rtl/sk_pkg.sv rtl/sk_ram_macro_1rw.sv rtl/sk_ram_macro_1r1w.sv rtl/sk_ram_mux.sv rtl/sk_ram_1rw.sv rtl/sk_ram_1r1w.sv \
	rtl/sk_macros.f
ECC_MEM_FILES := rtl/sk_secded_enc.sv rtl/sk_secded_dec.sv $(RAM_FILES) rtl/sk_ecc_mem.sv

# sk_ram_1rw: flops, 256x256 tiles in 2 columns and 4 rows, 2 half-used
# tiles, and 2048x39 tiles in 2 rows of 6 columns with two control groups each
define ram_1rw_test
$(eval $(call cocotb_test,ram_1rw_$(1)x$(2)))
ram_1rw_$(1)x$(2)_TOP := sk_ram_1rw
ram_1rw_$(1)x$(2)_MODULE := test_ram_1rw
ram_1rw_$(1)x$(2)_FILES := $(RAM_FILES)
ram_1rw_$(1)x$(2)_PARAMS := DEPTH=$(1) WIDTH=$(2)
ram_1rw_$(1)x$(2)_PYPATH := dv/unit/ram
endef

$(eval $(call ram_1rw_test,64,53))
$(eval $(call ram_1rw_test,1024,300))
$(eval $(call ram_1rw_test,128,493))
$(eval $(call ram_1rw_test,4096,200))

# sk_ram_1r1w: flops and 128x64 tiles in 2 columns and 8 rows
define ram_1r1w_test
$(eval $(call cocotb_test,ram_1r1w_$(1)x$(2)))
ram_1r1w_$(1)x$(2)_TOP := sk_ram_1r1w
ram_1r1w_$(1)x$(2)_MODULE := test_ram_1r1w
ram_1r1w_$(1)x$(2)_FILES := $(RAM_FILES)
ram_1r1w_$(1)x$(2)_PARAMS := DEPTH=$(1) WIDTH=$(2)
ram_1r1w_$(1)x$(2)_PYPATH := dv/unit/ram
endef

$(eval $(call ram_1r1w_test,32,74))
$(eval $(call ram_1r1w_test,1024,74))

# sk_ecc_mem: flops, two 256x256 row tiles, four words to a row (the action
# memory), and one row of 14 tiles in four control groups (a leaf column);
# each point starts from random state and answers to its own memory ID
define ecc_mem_test
$(eval $(call cocotb_test,ecc_mem_$(1)))
ecc_mem_$(1)_TOP := sk_ecc_mem
ecc_mem_$(1)_MODULE := test_ecc_mem
ecc_mem_$(1)_FILES := $(ECC_MEM_FILES)
ecc_mem_$(1)_PARAMS := $(2)
ecc_mem_$(1)_PYPATH := dv/unit/ram dv/unit/ecc
ecc_mem_$(1)_SIM_FLAGS = $$(call SIM_RANDOM_INIT,sk_ecc_mem)
endef

$(eval $(call ecc_mem_test,64x46,DEPTH=64 DATA_W=46 MEM_ID=5))
$(eval $(call ecc_mem_test,512x46,DEPTH=512 DATA_W=46 MEM_ID=58))
$(eval $(call ecc_mem_test,256x4x29,DEPTH=256 DATA_W=29 WORDS=4 MEM_ID=64))
$(eval $(call ecc_mem_test,2048x500,DEPTH=2048 DATA_W=500 MEM_ID=12))

# the copy in lane 1 of a two-lane build: two image rows in the entry, marks of lane 0 ignored
$(eval $(call ecc_mem_test,512x46_lane1,DEPTH=512 DATA_W=46 MEM_ID=58 LANE=1 IMAGE_DEPTH=2))
$(eval $(call ecc_mem_test,256x4x29_lane1,DEPTH=256 DATA_W=29 WORDS=4 MEM_ID=64 LANE=1 IMAGE_DEPTH=2))
$(eval $(call ecc_mem_test,2048x500_lane1,DEPTH=2048 DATA_W=500 MEM_ID=12 LANE=1 IMAGE_DEPTH=2))

# sk_fifo at a depth that is no power of two
define fifo_test
$(eval $(call cocotb_test,fifo_$(1)x$(2)))
fifo_$(1)x$(2)_TOP := sk_fifo
fifo_$(1)x$(2)_MODULE := test_fifo
fifo_$(1)x$(2)_FILES := rtl/sk_fifo.sv
fifo_$(1)x$(2)_PARAMS := DEPTH=$(1) WIDTH=$(2)
fifo_$(1)x$(2)_PYPATH := dv/unit/ram
endef

$(eval $(call fifo_test,40,64))
$(eval $(call fifo_test,4,8))
$(eval $(call fifo_test,1,16))

