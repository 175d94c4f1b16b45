; dualch_monitor: overseer_dualch (target 0 of mmio_bridge) and overseer_safe_out (target 1).
; Configures pair 0 equivalent and pair 1 antivalent, both with automatic start, DEBOUNCE
; and DISC ticks of PRESCALE + 1 clocks, MASK 3, then LOCK; unlocks the driver. Its loop
; copies RELEASE into the driver's COMMAND, so that output p is energized only while pair
; p is released, and reads the driver's CAUSE into RDATA. Each rising edge of a pair_irq
; sets IF0 or IF1 (GIE stays 0, nothing is vectored): the loop then clears INTCON, reads
; PENDING and writes it back (the acknowledge, before the state is read), reads STATE_0
; and STATE_1, and stores the three bytes at RAM[FSR++].
; Symbols from the bench: PRESCALE, DEBOUNCE, DISC, RECORDS (RAM address of the first
; record).
INDF    EQU 16
STATUS  EQU 17
INTCON  EQU 18
FSR     EQU 21
; overseer_dualch (Dual-channel safety input monitor, Registers), target 0
D_LOCK       EQU 0x03
D_PRESCALE   EQU 0x04
D_PENDING    EQU 0x06
D_MASK       EQU 0x07
D_RELEASE    EQU 0x08
D_CONFIG_0   EQU 0x10
D_CONFIG_1   EQU 0x18
D_STATE_0    EQU 0x30
D_STATE_1    EQU 0x34
ENABLE       EQU 0x01
ANTIVALENT   EQU 0x02
; overseer_safe_out (Safe-state output driver, Registers), target 1: 0x40 + address
S_CAUSE      EQU 0x42
S_COMMAND    EQU 0x44
S_KEY        EQU 0x4B
        movlb 0x10          ; the SFR/MMIO file
        clrf  INTCON        ; before MASK: the first pair_irq edge must find IF clear
        movlw RECORDS
        movwf FSR
        movlw D_PRESCALE
        movwf ADDR
        movlw PRESCALE
        call  write
        movlw D_CONFIG_0 + 1 ; DEBOUNCE_0
        movwf ADDR
        movlw DEBOUNCE
        call  write
        movlw D_CONFIG_0 + 2 ; DISC_LO_0
        movwf ADDR
        movlw DISC
        call  write
        movlw D_CONFIG_1 + 1 ; DEBOUNCE_1
        movwf ADDR
        movlw DEBOUNCE
        call  write
        movlw D_CONFIG_1 + 2 ; DISC_LO_1
        movwf ADDR
        movlw DISC
        call  write
        movlw D_CONFIG_0
        movwf ADDR
        movlw ENABLE
        call  write
        movlw D_CONFIG_1
        movwf ADDR
        movlw ENABLE + ANTIVALENT
        call  write
        movlw D_MASK
        movwf ADDR
        movlw 0x03
        call  write
        movlw D_LOCK
        movwf ADDR
        movlw 0x01
        call  write
        movlw S_KEY         ; the driver's unlock
        movwf ADDR
        movlw 0xC3
        call  write
        movlw 0x3C
        call  write
loop:   movlw D_RELEASE
        call  read
        movlw S_COMMAND
        movwf ADDR
        movf  RDATA, W
        call  write
        movlw S_CAUSE
        call  read
        movf  INTCON, W
        andlw 0x03          ; IF1, IF0
        btfsc STATUS, 2     ; Z: no pair_irq edge since the last pass
        goto  loop
        clrf  INTCON
        movlw D_PENDING
        call  bstore
        movf  RDATA, W      ; ADDR still PENDING: write back the bits read
        call  write
        movlw D_STATE_0
        call  bstore
        movlw D_STATE_1
        call  bstore
        goto  loop
; W = register address: one READ; the byte goes to RAM[FSR++] and stays in RDATA
bstore: call  read
        movf  RDATA, W
        movwf INDF
        incf  FSR, F
        return
        INCLUDE "bridge_access.asm"
