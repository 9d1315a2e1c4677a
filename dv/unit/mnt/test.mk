MNT_FILES := rtl/sk_pkg.sv rtl/sk_secded_enc.sv rtl/sk_secded_dec.sv rtl/sk_ram_macro_1rw.sv \
	rtl/sk_ram_macro_1r1w.sv rtl/sk_ram_mux.sv rtl/sk_ram_1rw.sv rtl/sk_ram_1r1w.sv rtl/sk_macros.f rtl/sk_ecc_mem.sv \
	rtl/sk_mnt_join.sv rtl/sk_mnt_head.sv dv/unit/mnt/sk_mnt_tb.sv

# the head with real slots on one pipeline of 4-slot leaves, and on two pipelines of 8-slot
# leaves, with one copy of each memory and with a copy in each of two lanes behind the join
define mnt_test
$(eval $(call cocotb_test,mnt_$(1)))
mnt_$(1)_TOP := sk_mnt_tb
mnt_$(1)_MODULE := $(or $(3),test_mnt)
mnt_$(1)_FILES := $(MNT_FILES)
mnt_$(1)_PARAMS := $(2)
mnt_$(1)_PYPATH := dv/unit/mnt dv/unit/ecc
endef

$(eval $(call mnt_test,small,TREES=1 LEAF_SIZE=4))
$(eval $(call mnt_test,two,TREES=2 LEAF_SIZE=8))
MNT_LANES_MODULES := test_mnt,test_mnt_lanes
$(eval $(call mnt_test,lanes_small,TREES=1 LEAF_SIZE=4 LANES=2,$(MNT_LANES_MODULES)))
$(eval $(call mnt_test,lanes_two,TREES=2 LEAF_SIZE=8 LANES=2,$(MNT_LANES_MODULES)))
