; A RAM-writing loop for a core reset in each phase; MMIO 23 and FSR set first.
        MOVLB   16
        MOVLW   0x3C
        MOVWF   0x17            ; MMIO 23
        MOVLW   0x20
        MOVWF   0x15            ; FSR
        MOVLB   0
        MOVLW   0x0F
loop:   ADDWF   0x30, F
        INCF    0x31, F
        GOTO    loop
