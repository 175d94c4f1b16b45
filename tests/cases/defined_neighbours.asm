; The defined codes next to the undefined ranges execute normally.
        GOTO    start
        ORG     8
        NOP
start:  DW      0x0000          ; NOP
        CALL    sub
        DW      0x0040          ; MOVLB 0
        DW      0x005F          ; MOVLB 31
        DW      0x0040
        DW      0x0080          ; MOVWF 0x00
        DW      0x00FF          ; MOVWF 0x7F
        DW      0x0100          ; CLRW
        DW      0x017F          ; CLRW (don't-care bits)
        DW      0x0180          ; CLRF 0x00
        DW      0x3AFF          ; XORLW 0xFF
        DW      0x3C01          ; SUBLW 1
        DW      0x3D01          ; SUBLW 1 (don't-care bit)
        DW      0x3E02          ; ADDLW 2
        DW      0x3F02          ; ADDLW 2 (don't-care bit)
        DW      0x3301          ; MOVLW 1 (don't-care bits)
        CALL    sub2
done:   GOTO    done
sub:    DW      0x0008          ; RETURN
sub2:   DW      0x37AA          ; RETLW 0xAA (don't-care bits)
