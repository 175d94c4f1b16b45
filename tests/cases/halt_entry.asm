; An interrupt entry due at the boundary of SET (IE0 and IF0 set by software, then
; GIE), for a halt request in each of its clocks.
        GOTO    main
        ORG     8
        MOVLB   16
        BCF     0x12, 0
        RETFIE
main:   MOVLB   16
        MOVLW   0x11
        MOVWF   0x12            ; IE0 and IF0
        NOP
set:    BSF     0x11, 7         ; GIE: entry at this boundary
        NOP
done:   GOTO    done
