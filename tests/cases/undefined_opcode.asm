; One undefined code (UNDEFINED_CODE, defined by the test) after some state:
; FAULT_UNDEFINED_OPCODE, halt at that address, no effect on W, STATUS or RAM.
        MOVLW   0x5A
        MOVWF   0x30
        ADDLW   0xA6            ; Z and C set
        DW      UNDEFINED_CODE
        MOVLW   0x11
        MOVWF   0x30
done:   GOTO    done
