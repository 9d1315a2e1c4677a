STATS_COMMA := ,
STATS_UNIT_FILES := rtl/sk_pkg.sv rtl/sk_ram_macro_1r1w.sv rtl/sk_ram_1r1w.sv rtl/sk_macros.f \
	rtl/sk_stats.sv dv/unit/stats/sk_stats_tb.sv

define stats_test
$(eval $(call cocotb_test,stats_$(1)))
stats_$(1)_TOP := sk_stats_tb
stats_$(1)_MODULE := $(3)
stats_$(1)_FILES := $(STATS_UNIT_FILES)
stats_$(1)_PARAMS := $(2)
stats_$(1)_PYPATH := dv/unit/stats
endef

# 128x64 tiles in two columns, narrow counters that saturate, flops, and full size
$(eval $(call stats_test,1024,RULES=1024,test_stats))
$(eval $(call stats_test,narrow,RULES=1024 PACKET_W=6 BYTE_W=12,test_stats$(STATS_COMMA)test_stats_saturation))
$(eval $(call stats_test,flops,RULES=32,test_stats))
$(eval $(call stats_test,full,RULES=32768,test_stats))
