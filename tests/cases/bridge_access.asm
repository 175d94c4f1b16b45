; bridge_access: mmio_bridge's registers and the routines that run one command on a
; target's register port and wait for DONE. The caller runs in the SFR/MMIO file
; (MOVLB 0x10).
ADDR    EQU 28
WDATA   EQU 29
CMD     EQU 30
RDATA   EQU 31
read:   movwf ADDR          ; W: the register; the byte lands in RDATA
        movlw 0x02          ; READ
        movwf CMD
        goto  poll
write:  movwf WDATA         ; W: the data; ADDR set by the caller
        movlw 0x01          ; WRITE
        movwf CMD
poll:   btfss CMD, 7        ; DONE?
        goto  poll
        return
