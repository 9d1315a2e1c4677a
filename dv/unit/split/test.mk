SPLIT_UNIT_FILES := rtl/sk_pkg.sv rtl/sk_ram_macro_1rw.sv rtl/sk_ram_mux.sv rtl/sk_ram_1rw.sv rtl/sk_macros.f \
	rtl/sk_secded_enc.sv rtl/sk_secded_dec.sv rtl/sk_ecc_mem.sv rtl/sk_tree_mem.sv \
	rtl/sk_tree_level.sv rtl/sk_split.sv dv/unit/split/sk_split_tb.sv

# split level 0 on flops, and the last level on a tiled memory
define split_test
$(eval $(call cocotb_test,split_$(1)))
split_$(1)_TOP := sk_split_tb
split_$(1)_MODULE := test_split
split_$(1)_FILES := $(SPLIT_UNIT_FILES)
split_$(1)_PARAMS := $(2)
split_$(1)_PYPATH := dv/unit/split dv/unit/tree
endef

$(eval $(call split_test,level0,LEVEL_INDEX=0 DEPTH=8 MEM_ID=2))
$(eval $(call split_test,level5,LEVEL_INDEX=5 DEPTH=128 MEM_ID=55))
