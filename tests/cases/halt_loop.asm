; A loop of byte, literal, bit and jump instructions for halt, run and step requests.
        MOVLB   0
        CLRF    0x20
loop:   INCF    0x20, F
        MOVF    0x20, W
        ADDLW   1
        BCF     0x21, 3
        GOTO    loop
