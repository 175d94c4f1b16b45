; A few steps, then an undefined opcode: FAULT_UNDEFINED_OPCODE at 0x004.
        MOVLW   0x5A
        MOVLB   16
        MOVWF   0x16            ; MMIO 22
        MOVWF   0x15            ; FSR
        DW      0x3B17
done:   GOTO    done
