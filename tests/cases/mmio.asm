; CPU access to the MMIO window 22..31: a write to every register, reads,
; read-modify-writes, a skip on an MMIO bit, and f[6:4] ignored in the SFR banks.
        MOVLB   16
        MOVLW   0xC6
        MOVWF   0x16
        MOVLW   0x07
        MOVWF   0x17
        MOVLW   0x18
        MOVWF   0x18
        MOVLW   0x01
        MOVWF   0x19
        MOVLW   0x1A
        MOVWF   0x1A
        MOVLW   0x1B
        MOVWF   0x1B
        MOVLW   0x1C
        MOVWF   0x1C
        MOVLW   0x1D
        MOVWF   0x1D
        MOVLW   0x1E
        MOVWF   0x1E
        MOVLW   0xFF
        MOVWF   0x1F
        MOVF    0x16, W         ; read
        ADDWF   0x17, F         ; read and write
        BSF     0x18, 7
        BTFSS   0x19, 0         ; set: taken
        CLRF    0x16
        INCF    0x1F, F         ; 0xFF + 1 = 0
        MOVLW   0x5A
        MOVWF   0x7A            ; register 26
        SWAPF   0x6A, W         ; register 26
        CLRF    0x1B            ; write, no read
        MOVF    0x1C, F         ; read and write back
done:   GOTO    done
