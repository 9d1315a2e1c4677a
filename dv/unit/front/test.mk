FRONT_FILES := rtl/sk_pkg.sv rtl/sk_macros.f rtl/sk_ram_macro_1rw.sv rtl/sk_ram_macro_1r1w.sv \
	rtl/sk_ram_mux.sv rtl/sk_ram_1rw.sv rtl/sk_ram_1r1w.sv rtl/sk_secded_enc.sv rtl/sk_secded_dec.sv \
	rtl/sk_ecc_mem.sv rtl/sk_mnt_stage.sv rtl/sk_ingress.sv rtl/sk_normalize.sv rtl/sk_desc_bank.sv rtl/sk_root.sv rtl/sk_keyline.sv rtl/sk_merge.sv \
	rtl/sk_resq.sv dv/unit/front/sk_front_tb.sv

# name, parameters
define front_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_front_tb
$(1)_MODULE := test_front
$(1)_FILES := $(FRONT_FILES)
$(1)_PYPATH := dv/unit/front dv/unit/tree
$(1)_PARAMS := $(2)
endef

$(eval $(call front_test,front,PROFILES=12 TREES=4 RULES=1024 ROUTE_TABLES=4))
$(eval $(call front_test,front_wide,PROFILES=64 TREES=2 RULES=2048 ROUTE_TABLES=16))
$(eval $(call front_test,front_single,PROFILES=1 TREES=1 RULES=1024 ROUTE_TABLES=1))
$(eval $(call front_test,front_lanes2,PROFILES=12 TREES=4 RULES=1024 ROUTE_TABLES=4 LANES=2))
$(eval $(call front_test,front_lanes2_single,PROFILES=1 TREES=1 RULES=1024 ROUTE_TABLES=1 LANES=2))
