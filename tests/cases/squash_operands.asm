; Taken skips whose squashed slots hold words with file operands: MMIO read,
; write and read-modify-write, a RAM write, and INDF reads and writes of bank
; 15 (out of range below 16 banks). A squashed word is not decoded: its operand
; is neither read nor written, no MMIO event, no fault.
        MOVLB   0
        MOVLW   0x5A
        MOVWF   0x20            ; RAM 0x020 = 0x5A: bit 1 set, bit 0 clear
        MOVWF   0x21
        MOVLB   16
        MOVLW   0x3C
        MOVWF   0x16            ; MMIO 22 = 0x3C: bit 0 clear, bit 2 set
        MOVLW   0xFF
        MOVWF   0x15            ; FSR = 0xFF
        BTFSC   0x16, 0         ; taken
        MOVF    0x16, W         ; squashed MMIO read
        BTFSS   0x16, 2         ; taken
        MOVWF   0x17            ; squashed MMIO write
        BTFSC   0x11, 6         ; STATUS bit 6 reads 0: taken
        INCF    0x18, F         ; squashed MMIO read-modify-write
        MOVLB   31              ; INDF: RAM {111, FSR} = 0x7FF
        BTFSC   0x11, 6         ; taken
        MOVF    0x10, W         ; squashed INDF read of bank 15
        BTFSC   0x11, 6         ; taken
        MOVWF   0x10            ; squashed INDF write of bank 15
        BTFSC   0x11, 6         ; taken
        BSF     0x10, 0         ; squashed INDF read-modify-write of bank 15
        MOVLB   0
        BTFSS   0x20, 1         ; taken
        CLRF    0x21            ; squashed RAM write
        MOVF    0x21, W         ; W = 0x5A
done:   GOTO    done
