; ram_write_loop: firmware for RESET aimed at data RAM writes. An endless loop in which almost
; every instruction writes RAM (MOV Rr,A, MOV @Ri,A, MOV Rr,#data, MOV @Ri,#data, XCH, XCHD,
; INC Rr, INC @Ri, DJNZ, CALL from pages 0 and 1), with a timer interrupt every 32 machine
; cycles (the handler reloads T with 0FFH) whose entry pushes the PC; the values change from
; pass to pass, and every byte is written before it is read. Hand-assembled (mkhex.py).

        ORG     000H
        JMP     START                   ; 000: 04 10
        ORG     007H
        JMP     ISRT                    ; 007: 04 80

        ORG     010H
START:  MOV     R1,#30H                 ; 010: B9 30
        MOV     @R1,#0C3H               ; 012: B1 C3
        INC     R1                      ; 014: 19
        MOV     @R1,#5AH                ; 015: B1 5A
        MOV     R2,#00H                 ; 017: BA 00
        MOV     R3,#00H                 ; 019: BB 00
        MOV     R6,#00H                 ; 01B: BE 00
        MOV     R7,#00H                 ; 01D: BF 00
        MOV     A,#0FFH                 ; 01F: 23 FF
        MOV     T,A                     ; 021: 62
        STRT    T                       ; 022: 55
        EN      TCNTI                   ; 023: 25
        CLR     A                       ; 024: 27
LOOP:   INC     A                       ; 025: 17
        MOV     R0,A                    ; 026: A8
        MOV     R5,A                    ; 027: AD
        MOV     R1,#30H                 ; 028: B9 30
        MOV     @R1,A                   ; 02A: A1
        INC     R1                      ; 02B: 19
        XCH     A,@R1                   ; 02C: 21
        XCHD    A,@R1                   ; 02D: 31
        XCH     A,R2                    ; 02E: 2A
        INC     R2                      ; 02F: 1A
        INC     @R1                     ; 030: 11
        MOV     R4,#03H                 ; 031: BC 03
INNER:  DJNZ    R4,INNER                ; 033: EC 33
        CALL    SUB                     ; 035: 14 60
        MOV     R0,#32H                 ; 037: B8 32
        MOV     @R0,A                   ; 039: A0
        MOV     @R0,#0A5H               ; 03A: B0 A5
        XCH     A,R0                    ; 03C: 28
        XCH     A,R0                    ; 03D: 28
        JMP     PAGE1                   ; 03E: 24 00

        ; R3 = A + 1, A = R3: the return addresses differ by call site (037H and 105H)
        ORG     060H
SUB:    MOV     R3,A                    ; 060: AB
        INC     R3                      ; 061: 1B
        XCH     A,R3                    ; 062: 2B
        RET                             ; 063: 83

        ; Timer handler: A kept in R6, T reloaded, R7 counts the entries
        ORG     080H
ISRT:   XCH     A,R6                    ; 080: 2E
        MOV     A,#0FFH                 ; 081: 23 FF
        MOV     T,A                     ; 083: 62
        INC     R7                      ; 084: 1F
        XCH     A,R6                    ; 085: 2E
        RETI                            ; 086: 93

        ORG     100H
PAGE1:  MOV     R1,#31H                 ; 100: B9 31
        XCHD    A,@R1                   ; 102: 31
        CALL    SUB                     ; 103: 14 60
        INC     R5                      ; 105: 1D
        MOV     R4,#02H                 ; 106: BC 02
INNER2: DJNZ    R4,INNER2               ; 108: EC 08
        JMP     LOOP                    ; 10A: 04 25
