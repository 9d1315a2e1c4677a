UPDATE_FILES := rtl/sk_pkg.sv rtl/sk_img_data.sv rtl/sk_img_write.sv rtl/sk_region_table.sv \
	rtl/sk_commit.sv rtl/sk_mnt_arb.sv rtl/sk_update.sv dv/unit/update/sk_update_tb.sv

# two tree pipelines of four regions, and four pipelines of three regions with 8-slot leaves
define update_test
$(eval $(call cocotb_test,update_$(1)))
update_$(1)_TOP := sk_update_tb
update_$(1)_MODULE := test_update
update_$(1)_FILES := $(UPDATE_FILES)
update_$(1)_PARAMS := $(2)
update_$(1)_PYPATH := dv/unit/update
endef

$(eval $(call update_test,small,PROFILES=4 TREES=2 LEAF_SIZE=4 RULES=1024 REGIONS=4))
$(eval $(call update_test,wide,PROFILES=8 TREES=4 LEAF_SIZE=8 RULES=2048 REGIONS=3))
