; scrub_system: unlocks the safe-state output driver (target 1 of mmio_bridge) and drives
; all its outputs on, then configures the program-memory scrubber (target 0): range,
; gap, reference and CTRL; RAM FLAGS bit 0 records that this is done, so that a core
; reset (which keeps the RAM) resumes the loop without configuring again. The loop reads
; the scrubber's STATUS, RESULT_0..3 (RESULT_0 first: one pass's value), COUNT_LO/HI,
; ERROR, REF_0..3 and the driver's CAUSE and FAULT_CAUSE into the record at RECORD,
; counts its rounds in LOOPS and adds RESULT_0 into SUM; a STATUS with MODIFIED set (a
; program load) is cleared and the scrubber learns again (RELEARN into CTRL), counted in
; LOADS; FAULT_FLAG bit 0, set by the host, is cleared and the core runs into an
; undefined opcode. Symbols from the test: START_LO, START_HI, END_LO, END_HI, GAP_LO,
; GAP_HI, REF_0 .. REF_3, MODE (the first CTRL value), RELEARN.
INDF    EQU 16
FSR     EQU 21
FLAGS   EQU 0x20            ; RAM, reached through FSR with BANK = 0x10
FAULT_FLAG EQU 0x21
LOOPS   EQU 0x22
SUM     EQU 0x23
LOADS   EQU 0x24
RECORD  EQU 0x30            ; 15 bytes
        movlb 0x10          ; the SFR/MMIO file
        movlw FLAGS
        movwf FSR
        btfsc INDF, 0
        goto  loop
        movlw 0x4B          ; driver KEY: the unlock
        movwf ADDR
        movlw 0xC3
        call  write
        movlw 0x3C
        call  write
        movlw 0x44          ; driver COMMAND: every output on
        movwf ADDR
        movlw 0xFF
        call  write
        movlw 0x08          ; scrubber START_LO
        movwf ADDR
        movlw START_LO
        call  write
        movlw 0x09          ; START_HI
        movwf ADDR
        movlw START_HI
        call  write
        movlw 0x0A          ; END_LO
        movwf ADDR
        movlw END_LO
        call  write
        movlw 0x0B          ; END_HI
        movwf ADDR
        movlw END_HI
        call  write
        movlw 0x06          ; GAP_LO
        movwf ADDR
        movlw GAP_LO
        call  write
        movlw 0x07          ; GAP_HI
        movwf ADDR
        movlw GAP_HI
        call  write
        movlw 0x0C          ; REF_0 .. REF_3
        movwf ADDR
        movlw REF_0
        call  write
        movlw 0x0D
        movwf ADDR
        movlw REF_1
        call  write
        movlw 0x0E
        movwf ADDR
        movlw REF_2
        call  write
        movlw 0x0F
        movwf ADDR
        movlw REF_3
        call  write
        movlw 0x02          ; CTRL
        movwf ADDR
        movlw MODE
        call  write
        movlw FLAGS
        movwf FSR
        bsf   INDF, 0
loop:   movlw RECORD
        movwf FSR
        movlw 0x03          ; STATUS
        call  bstore
        movlw 0x10          ; RESULT_0: latches RESULT_1..3
        call  bstore
        movlw 0x11
        call  bstore
        movlw 0x12
        call  bstore
        movlw 0x13
        call  bstore
        movlw 0x14          ; COUNT_LO: latches COUNT_HI
        call  bstore
        movlw 0x15
        call  bstore
        movlw 0x04          ; ERROR
        call  bstore
        movlw 0x0C          ; REF_0 .. REF_3
        call  bstore
        movlw 0x0D
        call  bstore
        movlw 0x0E
        call  bstore
        movlw 0x0F
        call  bstore
        movlw 0x42          ; driver CAUSE
        call  bstore
        movlw 0x55          ; driver FAULT_CAUSE
        call  bstore
        movlb 0x00          ; RAM bank 0, addressed directly
        incf  LOOPS, f
        movf  RECORD + 1, w ; RESULT_0 into SUM
        addwf SUM, f
        movlb 0x10
        movlw RECORD        ; STATUS.MODIFIED
        movwf FSR
        btfsc INDF, 4
        call  learn
        movlw FAULT_FLAG
        movwf FSR
        btfss INDF, 0
        goto  loop
        bcf   INDF, 0
        dw    0x3BFF        ; an undefined opcode: the core faults here
; W = register address: one READ; the byte goes to RAM[FSR++]
bstore: call  read
        movf  RDATA, w
        movwf INDF
        incf  FSR, f
        return
; MODIFIED: clear it, learn the new memory, count the load
learn:  movlw 0x03          ; STATUS, W1C
        movwf ADDR
        movlw 0x10          ; MODIFIED
        call  write
        movlw 0x02          ; CTRL
        movwf ADDR
        movlw RELEARN
        call  write
        movlw LOADS
        movwf FSR
        incf  INDF, f
        return
        INCLUDE "bridge_access.asm"
