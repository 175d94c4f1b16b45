; Gate-level test: two MMIO writes seen on the pins, then a jump to itself.
        MOVLB   16
        MOVLW   0x5A
        MOVWF   0x16
        MOVLW   0xA5
        MOVWF   0x1F
loop:   GOTO    loop
