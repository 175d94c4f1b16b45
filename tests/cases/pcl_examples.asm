; The specification's computed-jump examples (ADDWF PCL,F at 0x1F0, 0x1FE and 0x1FF
; with W = 3; a PCH write), PC wrap 0x7FF -> 0x000 and MOVLB with all 32 values.
        ORG     0x000
        XORLW   0xA5            ; W = 0 after reset; 0xA5 after the wrap from 0x7FF
        MOVLB   16
        BTFSC   0x11, 2         ; Z: second pass, after the wrap
        GOTO    banks
        MOVLW   3
        GOTO    0x1F0
        ORG     0x1F0
        ADDWF   0x13, F         ; reads 0xF1, jumps to 0x1F4
        ORG     0x1F4
        MOVLW   3
        GOTO    0x1FE
        ORG     0x1FE
        ADDWF   0x13, F         ; reads 0xFF, jumps to 0x102 (no carry into PCH)
        ORG     0x102
        MOVLW   3
        GOTO    0x1FF
        ORG     0x1FF
        ADDWF   0x13, F         ; PC+1 = 0x200: jumps to 0x203
        ORG     0x203
        MOVF    0x14, W         ; PCH reads 2
        MOVLW   7
        MOVWF   0x14            ; PCH write at 0x205: next PC 0x706
        ORG     0x706
        MOVF    0x13, W         ; PCL reads 0x07
        MOVLW   0xFE
        MOVWF   0x13            ; next PC 0x7FE
        ORG     0x7FE
        MOVLW   0xA5
        MOVLB   0               ; at 0x7FF: the next PC wraps to 0x000
        ORG     0x010
banks:  MOVLB   0
        MOVLB   1
        MOVLB   2
        MOVLB   3
        MOVLB   4
        MOVLB   5
        MOVLB   6
        MOVLB   7
        MOVLB   8
        MOVLB   9
        MOVLB   10
        MOVLB   11
        MOVLB   12
        MOVLB   13
        MOVLB   14
        MOVLB   15
        MOVLB   16
        MOVLB   17
        MOVLB   18
        MOVLB   19
        MOVLB   20
        MOVLB   21
        MOVLB   22
        MOVLB   23
        MOVLB   24
        MOVLB   25
        MOVLB   26
        MOVLB   27
        MOVLB   28
        MOVLB   29
        MOVLB   30
        MOVLB   31
done:   GOTO    done
