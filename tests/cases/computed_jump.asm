; Computed jumps: ADDWF PCL table, MOVWF PCL, a PCH page change, PCL/PCH reads
; (the address of the next instruction).
        MOVLB   16
        MOVF    0x13, W         ; PCL reads 0x02
        MOVF    0x14, W         ; PCH reads 0
        MOVLW   2
        CALL    table
        MOVWF   0x15            ; FSR = 0x33
        MOVLW   0
        CALL    table
        MOVLW   target
        MOVWF   0x13            ; jump within the page
        DW      0x3B00
target: MOVLW   1
        MOVWF   0x14            ; page change: next PC = 0x1xx
        DW      0x3B00
        ORG     0x10D
        MOVF    0x13, W         ; 0x0E
        MOVF    0x14, W         ; 1
        MOVLW   0x00
        MOVWF   0x14            ; back to page 0: 0x011
        ORG     0x011
        BSF     0x13, 5         ; RMW of PCL: PCL reads 0x12, | 0x20: 0x032
        ORG     0x032
        MOVLW   7
        MOVWF   0x14            ; page 7: 0x734
        ORG     0x734
        MOVLW   0xFF
        MOVWF   0x13            ; 0x7FF
        ORG     0x7FF
        GOTO    done
        ORG     0x040
done:   GOTO    done
        ORG     0x020
table:  ADDWF   0x13, F
        RETLW   0x11
        RETLW   0x22
        RETLW   0x33
