# Upsets of two copies of a wheel transmitter's shifter, CRC register and frame state, and of one
# copy of the pending flag and of the triplicated wheel limit and bit time, during the short
# control law. Every wheel must accept exactly the commands of the fault-free run, and the line
# must stay idle for the gap after every cut.
WHEELTX_TESTS := wheeltx_shift_stop wheeltx_shift_data wheeltx_shift_start wheeltx_crc wheeltx_bit_count \
                 wheeltx_pending wheeltx_limit_copy wheeltx_baud_copy wheeltx_cut_first wheeltx_cut_middle \
                 wheeltx_cut_last wheeltx_idle_state wheeltx_gap_state

$(foreach b,large small,$(foreach test,$(WHEELTX_TESTS),$(eval $(call top_test,$(test),$(b),control_short,$(test),+max_cycles=300000))))

# A cut at a bit time other than the reset value
$(foreach b,large small,$(eval $(call top_test,wheeltx_cut_baud,$(b),control_baud,wheeltx_cut_baud,+max_cycles=300000)))
