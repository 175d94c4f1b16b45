; RETURN with an empty stack after a balanced CALL/RETLW: FAULT_STACK_UNDERFLOW.
        CALL    leaf
        MOVWF   0x20
        RETURN
done:   GOTO    done
leaf:   RETLW   0x5A
