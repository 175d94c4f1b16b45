; GIE on, then MOVWF INTCON with W = IE0 only (IF bits 0): an IF0 set from the
; edge that starts its Q1 is kept by the write and counts for the entry decision.
        GOTO    main
        ORG     8
isr:    MOVLB   16
        BCF     0x12, 0         ; clear IF0
        INCF    0x10, F         ; entry counter at RAM[FSR]
        RETFIE
main:   MOVLB   16
        MOVLW   0x50
        MOVWF   0x15
        CLRF    0x10
        CLRF    0x12            ; IE and IF 0
        BSF     0x11, 7         ; GIE
        MOVLW   0x10            ; IE0 only, IF bits 0
        NOP
        NOP
write:  MOVWF   0x12
        NOP
        NOP
        NOP
done:   GOTO    done
