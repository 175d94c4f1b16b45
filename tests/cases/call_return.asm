; CALL, RETURN and RETLW nested to the full eight levels of the stack.
        MOVLW   0
        CALL    level1
        MOVWF   0x20
done:   GOTO    done
level1: CALL    level2
        ADDLW   1
        RETURN
level2: CALL    level3
        ADDLW   1
        RETURN
level3: CALL    level4
        ADDLW   1
        RETURN
level4: CALL    level5
        ADDLW   1
        RETURN
level5: CALL    level6
        ADDLW   1
        RETURN
level6: CALL    level7
        ADDLW   1
        RETURN
level7: CALL    level8
        ADDLW   1
        RETURN
level8: RETLW   0x40
