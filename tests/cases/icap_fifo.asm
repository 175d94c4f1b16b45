; icap_fifo: overseer_icap's event FIFO drained by the sequencer through mmio_bridge.
; Four channels on EDGE BOTH with DEBOUNCE and PRESCALE from the bench, MASK 0,
; EVENT_MASK 1 (written last); event_irq on IRQ pin 3. The routine clears IF3, then reads
; EVENT_0 until VALID = 0, storing each valid entry as five bytes at RAM[FSR++] (EVENT_0,
; EVENT_1..EVENT_4) and each end of a drain as two (the 0x00 of the empty read, EVENT_LOST).
; Symbols from the bench: PRESCALE, DEBOUNCE, RECORDS (RAM address of the first record).
INDF    EQU 16
STATUS  EQU 17
INTCON  EQU 18
FSR     EQU 21
; overseer_icap registers (Debounced input capture, Registers)
PRESCALE_LO EQU 0x02
CONFIG_0    EQU 0x10
DEBOUNCE_0  EQU 0x18
EVENT_0     EQU 0x30
EVENT_LOST  EQU 0x36
EVENT_MASK  EQU 0x38
EDGE_BOTH_ENABLE EQU 0x07
        goto  main
        org   8
        bcf   INTCON, 3     ; first, so that a push after the empty read makes a new edge
drain:  movlw EVENT_0
        call  bstore
        btfss RDATA, 7      ; VALID?
        goto  drained
        movlw EVENT_0 + 1
        call  bstore
        movlw EVENT_0 + 2
        call  bstore
        movlw EVENT_0 + 3
        call  bstore
        movlw EVENT_0 + 4
        call  bstore
        goto  drain
drained: movlw EVENT_LOST
        call  bstore
        retfie
; W = register address: one READ; the byte goes to RAM[FSR++]
bstore: call  read
        movf  RDATA, W
        movwf INDF
        incf  FSR, F
        return
main:   movlb 16
        movlw RECORDS
        movwf FSR
        movlw PRESCALE_LO
        movwf ADDR
        movlw PRESCALE
        call  write
        movlw DEBOUNCE_0
        movwf ADDR
        movlw DEBOUNCE
        call  write
        movlw DEBOUNCE_0 + 1
        movwf ADDR
        movlw DEBOUNCE
        call  write
        movlw DEBOUNCE_0 + 2
        movwf ADDR
        movlw DEBOUNCE
        call  write
        movlw DEBOUNCE_0 + 3
        movwf ADDR
        movlw DEBOUNCE
        call  write
        movlw CONFIG_0
        movwf ADDR
        movlw EDGE_BOTH_ENABLE
        call  write
        movlw CONFIG_0 + 1
        movwf ADDR
        movlw EDGE_BOTH_ENABLE
        call  write
        movlw CONFIG_0 + 2
        movwf ADDR
        movlw EDGE_BOTH_ENABLE
        call  write
        movlw CONFIG_0 + 3
        movwf ADDR
        movlw EDGE_BOTH_ENABLE
        call  write
        movlw EVENT_MASK
        movwf ADDR
        movlw 1
        call  write
        movlw 0x80          ; IE3
        movwf INTCON
        bsf   STATUS, 7     ; GIE
idle:   goto  idle
        INCLUDE "bridge_access.asm"
