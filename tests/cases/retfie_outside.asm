; RETFIE with no interrupt in service: FAULT_RETFIE_OUTSIDE, PC stays.
        MOVLW   0x42
        RETFIE
done:   GOTO    done
