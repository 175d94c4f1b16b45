; A ninth nested CALL: FAULT_STACK_OVERFLOW at the ninth CALL, nothing pushed.
        CALL    level1
done:   GOTO    done
level1: CALL    level2
level2: CALL    level3
level3: CALL    level4
level4: CALL    level5
level5: CALL    level6
level6: CALL    level7
level7: CALL    level8
level8: MOVLW   0x99
        CALL    level9          ; ninth push
level9: GOTO    level9
