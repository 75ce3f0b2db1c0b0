// Device block base addresses and the register headers of every block
#ifndef DOR_REGS_H
#define DOR_REGS_H

#define DOR_DEV_REGION_BASE 0x20000000u

#if __has_include("dor_sys.h")
#include "dor_sys.h"
#endif
#if __has_include("dor_safety.h")
#include "dor_safety.h"
#endif
#if __has_include("dor_vic.h")
#include "dor_vic.h"
#endif
#if __has_include("dor_timer.h")
#include "dor_timer.h"
#endif
#if __has_include("dor_sensor.h")
#include "dor_sensor.h"
#endif
#if __has_include("dor_actuator.h")
#include "dor_actuator.h"
#endif

#ifndef DOR_SYS_BASE
#define DOR_SYS_BASE 0x20000000u
#endif
#ifndef DOR_SAFETY_BASE
#define DOR_SAFETY_BASE 0x20001000u
#endif
#ifndef DOR_VIC_BASE
#define DOR_VIC_BASE 0x20002000u
#endif
#ifndef DOR_TIMER_BASE
#define DOR_TIMER_BASE 0x20003000u
#endif
#ifndef DOR_SENSOR_BASE
#define DOR_SENSOR_BASE 0x20004000u
#endif
#ifndef DOR_ACTUATOR_BASE
#define DOR_ACTUATOR_BASE 0x20005000u
#endif

// Program result mailbox watched by the testbench on the AHB pins
#define DOR_MAILBOX 0x80000000u

#endif
