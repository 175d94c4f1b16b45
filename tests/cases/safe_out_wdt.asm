; safe_out_wdt: configures the watchdog (target 0 of mmio_bridge) and the safe-state
; output driver (target 1), unlocks the driver and enables the watchdog; then, in a loop,
; writes the count left to the driver's COMMAND and services the watchdog after a delay,
; SERVICES times (0: 256 times), all from safe_out_start.asm; then reads the driver's CAUSE
; into RDATA again and again without servicing. Symbols from the test: PRESCALE, CLOSED,
; OPEN, DELAY, SERVICES, SETTLE, WIDTH, PERIOD, TPEN.
        INCLUDE "safe_out_start.asm"
stall:  movlw 0x42          ; driver CAUSE
        call  read
        goto  stall
        INCLUDE "wdt_routines.asm"
        INCLUDE "bridge_access.asm"
