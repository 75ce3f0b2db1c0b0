# Single upsets of a wheel transmitter's shifter, CRC register and pending flag during the short
# control law of the large build. A cut frame must be reported, and no wheel may accept a
# command other than a committed one.
WHEELTX_TESTS := wheeltx_shift_stop wheeltx_shift_data wheeltx_shift_start wheeltx_crc wheeltx_pending

$(foreach test,$(WHEELTX_TESTS),$(eval $(call top_test,$(test),large,control_short,$(test),+max_cycles=300000)))
