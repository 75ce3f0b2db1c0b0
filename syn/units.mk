# Design units that synthesis and layout take one at a time, and their build parameters

SYNTH_UNITS := dor_core dor_lockstep dor_recovery_unit dor_epoch_unit dor_tcm \
               dor_safety_unit dor_sensor_unit dor_actuator_unit

# The large build takes every unit's defaults. The small build reads rtl/dor_small.f,
# whose define sets the build of the cores, the recovery unit and the safety manager,
# and overrides the rest.
UNIT_PARAMS_small_dor_lockstep      := Lockstep=0
UNIT_PARAMS_small_dor_epoch_unit    := ItcmBytes=32768 DtcmBytes=32768
UNIT_PARAMS_small_dor_tcm           := Bytes=32768
UNIT_PARAMS_small_dor_sensor_unit   := NumSpi=2 NumGyro=1 NumUart=1
UNIT_PARAMS_small_dor_actuator_unit := NumWheel=2 NumMtq=0

# Units taken through layout, and whose netlists are proved against their RTL
PNR_UNITS   ?= $(SYNTH_UNITS)
EQUIV_UNITS ?= $(SYNTH_UNITS)
