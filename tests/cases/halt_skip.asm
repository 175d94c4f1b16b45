; A taken skip over an undefined word, for a halt request in each of its clocks.
        MOVLB   0
        MOVLW   1
        MOVWF   0x20
        NOP
skip:   BTFSS   0x20, 0
        DW      0x3B00          ; squashed: never executes
after:  MOVLW   0x33
        NOP
done:   GOTO    done
