; IRQ edges around INTCON writes that clear IF (GIE off): a MOVWF with W = IE2
; only (IF bits 0), a CLRF, and two CLRFs back to back. The window of hardware
; sets each write keeps runs from the edge that starts its Q1 to its own edge.
        MOVLB   16
        CLRF    0x12
        NOP
        NOP
        NOP
        MOVLW   0x40            ; IE2 only, IF bits 0
        NOP
        NOP
write:  MOVWF   0x12
        NOP
        NOP
        NOP
        NOP
        NOP
clear:  CLRF    0x12
        NOP
        NOP
        NOP
        NOP
        NOP
first:  CLRF    0x12
second: CLRF    0x12
        NOP
        NOP
done:   GOTO    done
