; IRQ edges in the same instruction as an INTCON write (GIE off): a read-modify-
; write setting IE1, a plain write of IE2 only, and a BCF clearing an IF0 that
; software had set. A flag set by hardware during the writing instruction stays.
        MOVLB   16
        CLRF    0x12
        NOP
        NOP
        NOP
rmw:    BSF     0x12, 5         ; IE1 by read-modify-write
        NOP
        NOP
        NOP
        MOVLW   0x40
write:  MOVWF   0x12            ; plain write: IE2, IF cleared
        NOP
        NOP
        MOVLW   0x01
        MOVWF   0x12            ; IF0 by software
        NOP
clear:  BCF     0x12, 0         ; clears IF0
        NOP
        NOP
        NOP
done:   GOTO    done
