; INDF/FSR in every bank pair: write through INDF with BANK[3:1] = 0..7 and FSR at
; both halves, read back directly with MOVLB, and an INDF read-modify-write.
        MOVLB   16
        MOVLW   0x80
        MOVWF   0x15
        MOVLW   0xA1
        MOVWF   0x10            ; RAM 0x080
        MOVLB   18
        MOVLW   0x05
        MOVWF   0x15
        MOVLW   0xA2
        MOVWF   0x10            ; RAM 0x105
        MOVLB   20
        MOVLW   0xFF
        MOVWF   0x15
        MOVWF   0x10            ; RAM 0x2FF
        INCF    0x10, F
        MOVLB   23
        MOVLW   0x40
        MOVWF   0x15
        MOVLW   0xA7
        MOVWF   0x10            ; RAM 0x340
        MOVLB   25
        MOVWF   0x10            ; RAM 0x440
        MOVLB   27
        BSF     0x10, 0         ; RAM 0x540
        MOVLB   29
        COMF    0x10, F         ; RAM 0x640
        MOVLB   31
        MOVLW   0xFF
        MOVWF   0x15
        MOVLW   0xA8
        MOVWF   0x10            ; RAM 0x7FF
        MOVLB   15
        MOVF    0x7F, W         ; direct read of 0x7FF
        MOVLB   2
        MOVF    0x05, W         ; direct read of 0x105
        MOVLB   5
        INCF    0x7F, F         ; direct 0x2FF
        MOVLB   16
        MOVF    0x10, W         ; INDF with BANK[3:1] = 0, FSR 0xFF
        MOVF    0x15, W         ; FSR reads back
done:   GOTO    done
