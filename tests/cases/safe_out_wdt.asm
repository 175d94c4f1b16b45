; safe_out_wdt: configures the watchdog (target 0 of mmio_bridge) and the safe-state
; output driver (target 1), unlocks the driver and enables the watchdog; then, in a loop,
; writes the count left to the driver's COMMAND and services the watchdog after a delay,
; SERVICES times (0: 256 times); then reads the driver's CAUSE into RDATA again and again
; without servicing. Symbols from the test: PRESCALE, CLOSED, OPEN, DELAY, SERVICES,
; SETTLE, WIDTH, PERIOD, TPEN.
ADDR    EQU 28
WDATA   EQU 29
CMD     EQU 30
DELAYS  EQU 22
LEFT    EQU 23
        movlb 0x10          ; the SFR/MMIO file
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
        call  write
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
        movlw 0x01          ; watchdog CTRL: ENABLE
        movwf ADDR
        call  write
loop:   movlw 0x44          ; driver COMMAND: the count left
        movwf ADDR
        movf  LEFT, w
        call  write
        movlw DELAY
        movwf DELAYS
spin:   decfsz DELAYS, f
        goto  spin
        movlw 0x0A          ; watchdog KEY
        movwf ADDR
        movlw 0x5A
        call  write
        movlw 0xA5
        call  write
        decfsz LEFT, f
        goto  loop
stall:  movlw 0x42          ; driver CAUSE
        movwf ADDR
        movlw 0x02          ; READ
        movwf CMD
        call  poll
        goto  stall
write:  movwf WDATA         ; W: the data; ADDR set by the caller
        movlw 0x01          ; WRITE
        movwf CMD
poll:   btfss CMD, 7        ; DONE?
        goto  poll
        return
