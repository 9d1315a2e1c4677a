STATS_COMMA := ,
STATS_UNIT_FILES := rtl/sk_pkg.sv rtl/sk_ram_macro_1r1w.sv rtl/sk_ram_mux.sv rtl/sk_ram_1r1w.sv rtl/sk_macros.f \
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

# two lanes: the one-lane tests on lane 0, and both lanes together
STATS_LANES := test_stats$(STATS_COMMA)test_stats_lanes
$(eval $(call stats_test,lanes2_1024,RULES=1024 LANES=2,$(STATS_LANES)))
$(eval $(call stats_test,lanes2_narrow,RULES=1024 LANES=2 PACKET_W=6 BYTE_W=12,$(STATS_LANES)$(STATS_COMMA)test_stats_saturation$(STATS_COMMA)test_stats_lanes_saturation))
$(eval $(call stats_test,lanes2_flops,RULES=32 LANES=2,$(STATS_LANES)))
