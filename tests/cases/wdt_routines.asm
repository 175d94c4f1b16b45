; wdt_routines: the watchdog (target 0 of mmio_bridge) through bridge_access's write.
; Symbols from the test: PRESCALE, CLOSED, OPEN, DELAY, SERVICES.
DELAYS  EQU 22              ; MMIO registers as the loops' counters
LEFT    EQU 23
wdt_setup:                  ; LEFT = SERVICES; the prescaler and both windows, not enabled
        movlw SERVICES
        movwf LEFT
        movlw 0x03          ; watchdog PRESCALE
        movwf ADDR
        movlw PRESCALE
        call  write
        movlw 0x04          ; watchdog CLOSED_LO
        movwf ADDR
        movlw CLOSED
        call  write
        movlw 0x06          ; watchdog OPEN_LO
        movwf ADDR
        movlw OPEN
        call  write
        movlw 0x07          ; watchdog OPEN_HI (resets to 4)
        movwf ADDR
        movlw 0x00
        goto  write
wdt_enable:
        movlw 0x01          ; watchdog CTRL: ENABLE
        movwf ADDR
        goto  write
delay_service:              ; DELAY turns of a spin loop, then the service
        movlw DELAY
        movwf DELAYS
spin:   decfsz DELAYS, f
        goto  spin
        movlw 0x0A          ; watchdog KEY: the two-byte sequence
        movwf ADDR
        movlw 0x5A
        call  write
        movlw 0xA5
        goto  write
