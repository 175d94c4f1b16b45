; wdt_monitor: configures the watchdog (target 0 of mmio_bridge) and its clock monitor
; (window, band, ON), enables the watchdog, then in a loop services it after a delay and
; reads its CAUSE into RDATA. Symbols from the test: PRESCALE, CLOSED, OPEN, DELAY,
; SERVICES, MON_WIN, MON_MIN, MON_MAX (each below 256).
        movlb 0x10          ; the SFR/MMIO file
        call  wdt_setup
        movlw 0x10          ; watchdog MON_WIN_LO
        movwf ADDR
        movlw MON_WIN
        call  write
        movlw 0x11          ; watchdog MON_WIN_HI (resets to 0xFF)
        movwf ADDR
        movlw 0x00
        call  write
        movlw 0x12          ; watchdog MON_MIN_LO
        movwf ADDR
        movlw MON_MIN
        call  write
        movlw 0x14          ; watchdog MON_MAX_LO
        movwf ADDR
        movlw MON_MAX
        call  write
        movlw 0x15          ; watchdog MON_MAX_HI (resets to 0xFF)
        movwf ADDR
        movlw 0x00
        call  write
        movlw 0x0F          ; watchdog MON_CTRL: ON
        movwf ADDR
        movlw 0x01
        call  write
        call  wdt_enable
loop:   call  delay_service
        movlw 0x0C          ; watchdog CAUSE
        call  read
        goto  loop
        INCLUDE "wdt_routines.asm"
        INCLUDE "bridge_access.asm"
