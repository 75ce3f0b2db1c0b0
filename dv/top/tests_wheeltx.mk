# Upsets of two copies of a wheel transmitter's shifter, CRC register and bit-time counter, and
# of one copy of the pending flag and of the triplicated wheel limit and bit time, during the
# short control law. Every wheel must accept exactly the commands of the fault-free run.
WHEELTX_TESTS := wheeltx_shift_stop wheeltx_shift_data wheeltx_shift_start wheeltx_crc wheeltx_bit_count \
                 wheeltx_pending wheeltx_limit_copy wheeltx_baud_copy

$(foreach b,large small,$(foreach test,$(WHEELTX_TESTS),$(eval $(call top_test,$(test),$(b),control_short,$(test),+max_cycles=300000))))
