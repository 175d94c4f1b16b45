; RETFIE inside an ISR: a plain return when nothing is pending, an immediate
; re-entry when another enabled flag is still set.
        GOTO    main
        ORG     8
isr:    MOVLB   16
        INCF    0x10, F         ; entry counter at RAM[FSR]
        BTFSC   0x12, 0
        GOTO    clear0
        BCF     0x12, 1
        RETFIE
clear0: BCF     0x12, 0
        RETFIE                  ; IF1 may still be pending
main:   MOVLB   16
        MOVLW   0x60
        MOVWF   0x15
        CLRF    0x10
        MOVLW   0x30
        MOVWF   0x12            ; IE0, IE1
        BSF     0x11, 7         ; GIE
        NOP
        NOP
        NOP
        NOP
        NOP
        NOP
        NOP
        NOP
        NOP
        NOP
        MOVF    0x10, W
done:   GOTO    done
