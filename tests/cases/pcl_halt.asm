; A computed jump by MOVWF PCL, for a halt request in each of its clocks.
        MOVLB   16
        MOVLW   target
jump:   MOVWF   0x13            ; PCL write: computed jump
        DW      0x3B00
        DW      0x3B00
        ORG     0x010
target: MOVLW   0x44
        NOP
done:   GOTO    done
