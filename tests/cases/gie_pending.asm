; BSF STATUS,7 with IE0 and IF0 already set: the entry is at its own boundary.
        GOTO    main
        ORG     8
isr:    MOVLB   16
        BCF     0x12, 0
        RETFIE
main:   MOVLB   16
        MOVLW   0x11
        MOVWF   0x12            ; IE0 and IF0, GIE still 0
        NOP
set:    BSF     0x11, 7         ; entry at this boundary
        NOP
done:   GOTO    done
