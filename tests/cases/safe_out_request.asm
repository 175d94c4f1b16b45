; safe_out_request: configures the watchdog (target 0 of mmio_bridge) and the safe-state
; output driver (target 1), unlocks the driver and enables the watchdog; then, in a loop,
; writes the count left to the driver's COMMAND and services the watchdog after a delay,
; SERVICES times (0: 256 times), all from safe_out_start.asm; then writes REQUEST to the
; driver's SAFE_REQUEST; then, forever, writes COMMAND (ignored in the safe state),
; services the watchdog and reads the driver's CAUSE into RDATA. Symbols from the test:
; PRESCALE, CLOSED, OPEN, DELAY, SERVICES, SETTLE, WIDTH, PERIOD, TPEN, REQUEST.
        INCLUDE "safe_out_start.asm"
        movlw 0x54          ; driver SAFE_REQUEST
        movwf ADDR
        movlw REQUEST
        call  write
held:   movlw 0x44          ; driver COMMAND: all on
        movwf ADDR
        movlw 0xFF
        call  write
        call  delay_service
        movlw 0x42          ; driver CAUSE
        call  read
        goto  held
        INCLUDE "wdt_routines.asm"
        INCLUDE "bridge_access.asm"
