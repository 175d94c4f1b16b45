; Bit instructions and every skip, taken and not taken. The squashed slots hold
; undefined codes and control flow, which must have no effect at all.
        MOVLB   0
        MOVLW   0xA5
        MOVWF   0x30
        BCF     0x30, 0
        BSF     0x30, 1
        BCF     0x30, 7
        BSF     0x30, 6
        BTFSC   0x30, 1         ; set: not taken
        MOVLW   0x11
        BTFSC   0x30, 0         ; clear: taken
        DW      0x3B00
        BTFSS   0x30, 0         ; clear: not taken
        MOVLW   0x22
        BTFSS   0x30, 6         ; set: taken
        DW      0x0001
        MOVLW   1
        MOVWF   0x31
        MOVLW   0xFF
        MOVWF   0x32
        DECFSZ  0x31, W         ; result 0 to W: taken
        RETURN
        DECFSZ  0x32, F         ; 0xFE: not taken
        MOVLW   0x33
        INCFSZ  0x32, W         ; 0xFF: not taken
        MOVLW   0x44
        INCFSZ  0x32, F         ; 0xFE + 1 = 0xFF: not taken
        MOVLW   0x55
        INCFSZ  0x32, F         ; 0xFF + 1 = 0: taken
        GOTO    0x7FF
        BTFSS   0x32, 3         ; 0: not taken
        BSF     0x32, 3
        MOVLB   16
        BSF     0x11, 0         ; STATUS.C by bit instruction
        BTFSS   0x11, 0         ; taken
        CALL    0x100
        BCF     0x11, 0
        BTFSC   0x11, 0         ; taken
        RETFIE
        NOP
done:   GOTO    done
