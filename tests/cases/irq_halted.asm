; IF sets made while the core is halted, against the INTCON write of the first
; slot that a RUN or STEP starts (GIE off). The test sets WRITE_WORD: MOVWF 0x12
; (W = IE0 only, IF bits 0), CLRF 0x12, or a read-modify-write BCF or BSF of it.
        MOVLB   16
        MOVLW   0x10
write:  DW      WRITE_WORD
        MOVF    0x12, W         ; the flags the write left
        MOVWF   0x16            ; MMIO 22
done:   GOTO    done
