; RRF/RLF through C, SWAPF, the no-flag group leaving a full flag set alone,
; and STATUS as a destination winning over the flag update (bit 6 reads 0).
        MOVLB   0
        MOVLW   0x81
        MOVWF   0x40
        MOVLB   16
        MOVLW   0x00
        MOVWF   0x11            ; C = 0
        MOVLB   0
        RRF     0x40, F         ; 0x40, C = 1
        RRF     0x40, F         ; 0xA0, C = 0
        RLF     0x40, F         ; 0x40, C = 1
        RLF     0x40, W         ; 0x81, C = 0
        SWAPF   0x40, F
        MOVLB   16
        MOVLW   0x3F
        MOVWF   0x11            ; every arithmetic flag set
        MOVLB   0
        CLRW
        CLRF    0x41
        MOVWF   0x42
        MOVLW   0x00
        SWAPF   0x41, F
        DECFSZ  0x43, F
        NOP
        INCFSZ  0x43, F
        NOP
        BCF     0x41, 2
        BSF     0x41, 3
        NOP
        GOTO    next
next:   CALL    leaf
        MOVLB   16
        MOVLW   0x00
        MOVWF   0x11            ; every flag clear
        MOVLB   0
        CLRW
        CLRF    0x41
        SWAPF   0x41, W
        MOVLB   16
        MOVLW   0xFF
        MOVWF   0x11            ; bit 6 ignored: 0xBF
        MOVLW   0x01
        ADDWF   0x11, F         ; STATUS written: the sum wins over the flags
        MOVLW   0xFE
        ADDWF   0x11, W         ; to W: the flags are updated
        MOVLW   0x80
        MOVWF   0x11            ; GIE alone
        COMF    0x11, F
        RRF     0x11, F
        INCF    0x11, F
        CLRF    0x11
done:   GOTO    done
leaf:   RETLW   0x99
