; GIE and IE0 on; BLOCK_WORD (set by the test: BCF STATUS,7 or CLRF INTCON) at
; BLOCK clears one of them while the test sets IF0 during it: no entry.
        GOTO    main
        ORG     8
isr:    MOVLB   16
        BCF     0x12, 0
        RETFIE
main:   MOVLB   16
        MOVLW   0x10
        MOVWF   0x12            ; IE0
        BSF     0x11, 7         ; GIE
        NOP
        NOP
block:  DW      BLOCK_WORD
        NOP
        NOP
done:   GOTO    done
