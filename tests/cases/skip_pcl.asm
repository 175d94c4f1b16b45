; A taken skip that also writes PCL: INCFSZ PCL,F at 0x0FE reads 0xFF, writes 0x00
; (next PC 0x000) and skips, so the word at 0x000 is squashed and the next
; instruction is at 0x001 (next PC + 1): the saved or halted PC of an entry or halt.
        ORG     0
        GOTO    main            ; squashed after the INCFSZ
        GOTO    back            ; 0x001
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
        GOTO    skip
back:   MOVLW   0x77
        NOP
        NOP
done:   GOTO    done
        ORG     0x0FE
skip:   INCFSZ  0x13, F
