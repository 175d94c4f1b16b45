; One of every instruction class, for the clocks-per-instruction figure; the test
; adds an IRQ edge so that an interrupt entry and a RETFIE are timed too.
        GOTO    main
        ORG     8
isr:    MOVLB   16
        BCF     0x12, 0
        RETFIE
main:   NOP
        MOVLB   16
        MOVLW   0x10
        MOVWF   0x12            ; IE0
        BSF     0x11, 7         ; GIE
        MOVLW   0x70
        MOVWF   0x15            ; FSR
        MOVWF   0x10            ; INDF
        MOVWF   0x16            ; MMIO
        ADDWF   0x16, F
        SUBLW   3
        ANDLW   0x0F
        IORLW   0x20
        XORLW   0x01
        ADDLW   0x01
        CLRW
        CLRF    0x10
        INCFSZ  0x10, F         ; not taken
        DECFSZ  0x10, F         ; taken
        NOP
        BTFSC   0x10, 0         ; taken
        NOP
        BTFSS   0x10, 0         ; not taken
        BTFSS   0x11, 7         ; taken
        NOP
        CALL    sub
        MOVLW   low_target
        MOVWF   0x13            ; computed jump
        NOP
low_target:
        SWAPF   0x16, F
        RRF     0x16, F
        RLF     0x16, F
        COMF    0x16, W
        NOP
        NOP
        NOP
        NOP
        GOTO    done
done:   GOTO    done
sub:    CALL    leaf
        RETURN
leaf:   RETLW   0x3C
