# the meter's own files in the order of the design's file list
METER_RTL := $(addprefix rtl/,$(filter sk_meter%.sv,$(shell sed -e 's|//.*||' rtl/sk_acl.f)))
METER_UNIT_FILES := rtl/sk_pkg.sv rtl/sk_secded_enc.sv rtl/sk_secded_dec.sv rtl/sk_ram_macro_1r1w.sv rtl/sk_ram_mux.sv \
	rtl/sk_ram_1r1w.sv rtl/sk_macros.f $(METER_RTL) dv/unit/meter/sk_meter_tb.sv

define meter_test
$(eval $(call cocotb_test,meter_$(1)))
meter_$(1)_TOP := sk_meter_tb
meter_$(1)_MODULE := test_meter
meter_$(1)_FILES := $(METER_UNIT_FILES)
meter_$(1)_PARAMS := $(2)
meter_$(1)_PYPATH := dv/unit/meter
endef

# 1,024 rules on 128x64 tiles, with one lane and with two lanes on four banks
$(eval $(call meter_test,1024,RULES=1024 LANES=1))
$(eval $(call meter_test,lanes2_1024,RULES=1024 LANES=2))
