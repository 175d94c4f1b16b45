; Every byte-oriented instruction, result to W and to f, on bank-0 RAM; zero and
; non-zero results for the Z-only group; a bounded DECFSZ loop.
        MOVLB   0
        MOVLW   0x3C
        MOVWF   0x20
        MOVLW   0x0F
        MOVWF   0x21
        CLRF    0x22
        MOVLW   0x01
        MOVWF   0x23
        MOVLW   0xFF
        MOVWF   0x24
        MOVF    0x22, W         ; zero
        MOVF    0x20, W
        MOVF    0x21, F
        MOVLW   0x0F
        SUBWF   0x20, W
        SUBWF   0x21, F         ; equal operands: zero, no borrow
        DECF    0x23, W         ; zero
        DECF    0x22, F         ; 0x00 -> 0xFF
        MOVLW   0xF0
        IORWF   0x21, W
        IORWF   0x22, F
        ANDWF   0x20, W
        ANDWF   0x21, F         ; zero
        XORWF   0x24, W
        XORWF   0x24, F
        ADDWF   0x20, W
        ADDWF   0x23, F
        COMF    0x24, W
        COMF    0x22, F
        INCF    0x24, W
        INCF    0x20, F
        CLRW
        MOVWF   0x25
        IORWF   0x25, W         ; zero
        RRF     0x20, W
        RRF     0x20, F
        RLF     0x21, W
        RLF     0x21, F
        SWAPF   0x20, W
        SWAPF   0x20, F
        MOVLW   3
        MOVWF   0x26            ; loop counter
        CLRF    0x27
loop:   INCF    0x27, F
        DECFSZ  0x26, F
        GOTO    loop
        MOVF    0x27, W
done:   GOTO    done
