; RETFIE outside an interrupt after an ISR has returned: FAULT_RETFIE_OUTSIDE.
        GOTO    main
        ORG     8
isr:    MOVLB   16
        BCF     0x12, 0         ; clear IF0
        INCF    0x10, F
        RETFIE
main:   MOVLB   16
        MOVLW   0x50
        MOVWF   0x15
        CLRF    0x10
        MOVLW   0x11
        MOVWF   0x12            ; IE0 and IF0 by software
        BSF     0x11, 7         ; entry at this boundary
        NOP
late:   RETFIE                  ; outside: the ISR has returned
done:   GOTO    done
