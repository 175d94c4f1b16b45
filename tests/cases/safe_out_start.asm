; safe_out_start: the start shared by safe_out_wdt and safe_out_request, pasted in place:
; configures the watchdog (target 0 of mmio_bridge) and the safe-state output driver
; (target 1), unlocks the driver and enables the watchdog; then, in a loop, writes the
; count left to the driver's COMMAND and services the watchdog after a delay, SERVICES
; times (0: 256 times). Symbols from the test: PRESCALE, CLOSED, OPEN, DELAY, SERVICES,
; SETTLE, WIDTH, PERIOD, TPEN.
        movlb 0x10          ; the SFR/MMIO file
        call  wdt_setup
        movlw 0x4C          ; driver SETTLE_LO
        movwf ADDR
        movlw SETTLE
        call  write
        movlw 0x4E          ; driver WIDTH_LO
        movwf ADDR
        movlw WIDTH
        call  write
        movlw 0x50          ; driver PERIOD_LO
        movwf ADDR
        movlw PERIOD
        call  write
        movlw 0x51          ; driver PERIOD_HI (resets to 4)
        movwf ADDR
        movlw 0x00
        call  write
        movlw 0x4A          ; driver TP_ENABLE
        movwf ADDR
        movlw TPEN
        call  write
        movlw 0x4B          ; driver KEY: the unlock
        movwf ADDR
        movlw 0xC3
        call  write
        movlw 0x3C
        call  write
        call  wdt_enable
loop:   movlw 0x44          ; driver COMMAND: the count left
        movwf ADDR
        movf  LEFT, w
        call  write
        call  delay_service
        decfsz LEFT, f
        goto  loop
