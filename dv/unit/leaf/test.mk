LEAF_UNIT_FILES := rtl/sk_pkg.sv rtl/sk_ram_macro_1rw.sv rtl/sk_ram_mux.sv rtl/sk_ram_1rw.sv rtl/sk_macros.f \
	rtl/sk_secded_enc.sv rtl/sk_secded_dec.sv rtl/sk_ecc_mem.sv rtl/sk_tree_mem.sv \
	rtl/sk_rule_match.sv rtl/sk_leaf_best.sv rtl/sk_leaf.sv dv/unit/leaf/sk_leaf_tb.sv

# eight columns on flops and four columns on tiled memories
define leaf_test
$(eval $(call cocotb_test,leaf_$(1)))
leaf_$(1)_TOP := sk_leaf_tb
leaf_$(1)_MODULE := test_leaf
leaf_$(1)_FILES := $(LEAF_UNIT_FILES)
leaf_$(1)_PARAMS := $(2)
leaf_$(1)_PYPATH := dv/unit/leaf dv/unit/tree
endef

$(eval $(call leaf_test,8x8,LEAF_SIZE=8 DEPTH=8 MEM_ID_BASE=8))
$(eval $(call leaf_test,4x64,LEAF_SIZE=4 DEPTH=64 MEM_ID_BASE=56))
