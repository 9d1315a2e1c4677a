TREE_UNIT_FILES := rtl/sk_pkg.sv rtl/sk_ram_macro_1rw.sv rtl/sk_ram_mux.sv rtl/sk_ram_1rw.sv rtl/sk_macros.f \
	rtl/sk_secded_enc.sv rtl/sk_secded_dec.sv rtl/sk_ecc_mem.sv rtl/sk_mnt_stage.sv rtl/sk_tree_mem.sv \
	rtl/sk_tree_level.sv rtl/sk_rule_match.sv rtl/sk_cut_index.sv rtl/sk_cut.sv rtl/sk_split.sv rtl/sk_leaf_best.sv rtl/sk_leaf.sv \
	rtl/sk_tree.sv dv/unit/tree/sk_tree_tb.sv

# a whole tree pipeline at the smallest rule capacity
define tree_test
$(eval $(call cocotb_test,tree_$(1)))
tree_$(1)_TOP := sk_tree_tb
tree_$(1)_MODULE := test_tree
tree_$(1)_FILES := $(TREE_UNIT_FILES)
tree_$(1)_PARAMS := $(2)
tree_$(1)_PYPATH := dv/unit/tree
endef

$(eval $(call tree_test,4x8,TREE_INDEX=1 TREES=4 LEAF_SIZE=8 RULES=1024))
$(eval $(call tree_test,1x4,TREE_INDEX=0 TREES=1 LEAF_SIZE=4 RULES=1024))
