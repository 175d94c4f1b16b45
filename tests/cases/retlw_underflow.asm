; RETLW with an empty stack: FAULT_STACK_UNDERFLOW, W keeps its value.
        MOVLW   0x12
        RETLW   0x34
done:   GOTO    done
