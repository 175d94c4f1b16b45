; wdt_service: configures the watchdog (target 0 of mmio_bridge), enables it and services
; it after a delay loop, SERVICES times (0: 256 times); then reads CAUSE into RDATA again
; and again without servicing. Symbols from the test: PRESCALE, CLOSED, OPEN, DELAY,
; SERVICES.
        movlb 0x10          ; the SFR/MMIO file
        call  wdt_setup
        call  wdt_enable
loop:   call  delay_service
        decfsz LEFT, f
        goto  loop
stall:  movlw 0x0C          ; watchdog CAUSE
        call  read
        goto  stall
        INCLUDE "wdt_routines.asm"
        INCLUDE "bridge_access.asm"
