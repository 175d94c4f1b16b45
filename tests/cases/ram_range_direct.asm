; Direct RAM access to every bank in turn; the first bank at or above RAM_BANKS
; faults with FAULT_RAM_RANGE and writes nothing.
        MOVLW   0x11
        MOVLB   0
        MOVWF   0x7F
        MOVLB   1
        MOVWF   0x00
        MOVWF   0x7F
        MOVLB   2
        MOVWF   0x00
        MOVLB   7
        MOVF    0x10, W
        MOVLB   15
        MOVWF   0x7F
done:   GOTO    done
