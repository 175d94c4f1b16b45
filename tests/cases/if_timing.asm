; IRQ-to-IF timing: an INTCON read in Q3 (GIE off), then GIE and IE0 on and a row
; of NOPs where the test places an edge around the Q4 of TARGET.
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
        NOP
        NOP
probe:  MOVF    0x12, W         ; INTCON read in Q3
        NOP
        NOP
        MOVLW   0x10
        MOVWF   0x12            ; IE0, IF cleared
        BSF     0x11, 7         ; GIE
        NOP
        NOP
        NOP
target: NOP
        NOP
        NOP
        NOP
done:   GOTO    done
