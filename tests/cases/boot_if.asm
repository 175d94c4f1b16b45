; IF sets made since a block reset with the strap at 0, the RAM initialization
; included, against an INTCON write of the second slot (GIE off). BANK is 0
; after the reset, so the first slot (MOVLB) cannot reach INTCON. The test sets
; SECOND_WORD: CLRF 0x12, MOVWF 0x12 (W = 0 after the reset), BCF 0x12, 1 or NOP.
        MOVLB   16              ; 0x000, the first slot
        DW      SECOND_WORD
        MOVF    0x12, W         ; the flags the write left
        MOVWF   0x16            ; MMIO 22
done:   GOTO    done
