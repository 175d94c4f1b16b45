; An IF set while halted, kept by the INTCON write of the first slot after a
; STEP, makes the interrupt due at that write's boundary (GIE on, the write
; enables IE0). The ISR stores the INTCON it sees to MMIO 23 and stops.
        GOTO    main
        ORG     8
isr:    MOVF    0x12, W
        MOVWF   0x17            ; MMIO 23
isr_end: GOTO   isr_end
main:   MOVLB   16
        BSF     0x11, 7         ; GIE
        MOVLW   0x10
write:  MOVWF   0x12            ; IE0 only, IF bits 0
        NOP
done:   GOTO    done
