; An interrupt arriving on a taken skip. The test sets SKIP_WORD (DECFSZ, INCFSZ,
; BTFSC or BTFSS on RAM 0x020) and OPERAND (a value that makes the skip taken),
; and places the IRQ0 edge in every clock of the skip and of its squashed slot.
        GOTO    main
        ORG     8
isr:    MOVLB   16
        BCF     0x12, 0         ; clear IF0
        INCF    0x10, F         ; entry counter at RAM[FSR]
        RETFIE
main:   MOVLB   16
        MOVLW   0x50
        MOVWF   0x15            ; FSR: counter at RAM 0x050
        CLRF    0x10
        MOVLW   0x10
        MOVWF   0x12            ; IE0
        BSF     0x11, 7         ; GIE
        MOVLB   0
        MOVLW   OPERAND
        MOVWF   0x20
skip:   DW      SKIP_WORD
        DW      0x3B00          ; squashed: faults if it ever executes
after:  MOVLW   0x77
        NOP
        NOP
        NOP
done:   GOTO    done
