; Indirect access through INDF: bank = {BANK[3:1], FSR[7]}; a read beyond
; RAM_BANKS faults with FAULT_RAM_RANGE.
        MOVLB   16
        MOVLW   0x7F
        MOVWF   0x15            ; FSR
        MOVLW   0x66
        MOVWF   0x10            ; INDF -> RAM 0x07F
        MOVLW   0xFF
        MOVWF   0x15
        MOVF    0x10, W         ; RAM 0x0FF (bank 1)
        MOVLB   18              ; BANK[3:1] = 1: banks 2 and 3
        MOVLW   0x00
        MOVWF   0x15
        MOVF    0x10, W         ; RAM 0x100 (bank 2)
        MOVLB   31              ; BANK[3:1] = 7
        MOVLW   0x80
        MOVWF   0x15
        INCF    0x10, F         ; RAM 0x780 (bank 15)
done:   GOTO    done
