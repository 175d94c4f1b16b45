; wdt_service: configures the watchdog (target 0 of mmio_bridge), enables it and services
; it after a delay loop, SERVICES times (0: 256 times); then reads CAUSE into RDATA again
; and again without servicing. Symbols from the test: PRESCALE, CLOSED, OPEN, DELAY,
; SERVICES.
ADDR    EQU 28
WDATA   EQU 29
CMD     EQU 30
DELAYS  EQU 22
LEFT    EQU 23
        movlb 0x10          ; the SFR/MMIO file
        movlw SERVICES
        movwf LEFT
        movlw 0x03          ; PRESCALE
        movwf ADDR
        movlw PRESCALE
        call  write
        movlw 0x04          ; CLOSED_LO
        movwf ADDR
        movlw CLOSED
        call  write
        movlw 0x06          ; OPEN_LO
        movwf ADDR
        movlw OPEN
        call  write
        movlw 0x07          ; OPEN_HI (resets to 4)
        movwf ADDR
        movlw 0x00
        call  write
        movlw 0x01          ; CTRL: ENABLE
        movwf ADDR
        call  write
loop:   movlw DELAY
        movwf DELAYS
spin:   decfsz DELAYS, f
        goto  spin
        movlw 0x0A          ; KEY
        movwf ADDR
        movlw 0x5A
        call  write
        movlw 0xA5
        call  write
        decfsz LEFT, f
        goto  loop
stall:  movlw 0x0C          ; CAUSE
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
