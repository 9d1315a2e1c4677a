ECC_FILES := rtl/sk_pkg.sv rtl/sk_secded_enc.sv rtl/sk_secded_dec.sv dv/unit/ecc/sk_secded_tb.sv

define ecc_test
$(eval $(call cocotb_test,ecc_$(1)))
ecc_$(1)_TOP := sk_secded_tb
ecc_$(1)_MODULE := test_secded
ecc_$(1)_FILES := $(ECC_FILES)
ecc_$(1)_PARAMS := DATA_W=$(1)
ecc_$(1)_PYPATH := dv/unit/ecc
endef

$(foreach width,8 29 46 64 483 500,$(eval $(call ecc_test,$(width))))
