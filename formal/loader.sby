# Control proof of bedrock_loader: one response per request in request order, no response without
# room, never waiting, configuration only at a boundary, program memory only while held, a prog
# READ complete at P + 4, hold request and sticky memory-error flag, every request answered in
# time. State reduced for the proof: RSP_DEPTH 2, 4 clocks per machine cycle. Task prove: every
# property but the answer time, with the harness's lemmas, by k-induction. Task age: the answer
# time by PDR, assuming those lemmas (sound because task prove proves them on the same harness).
# Run from the repository root.
[tasks]
prove
age
cover

[options]
prove: mode prove
prove: depth 8
age: mode prove
age: timeout 1200
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
age: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -I . -G RSP_DEPTH=2 -G MC_CLKS=4 -G GROUP=9 -G LEMMAS=1 bedrock_pkg.sv bedrock_loader_pkg.sv bedrock_ecc_enc.sv bedrock_ecc_dec.sv bedrock_loader_check.sv bedrock_loader_hold.sv bedrock_loader_mem.sv bedrock_loader_cq.sv bedrock_loader.sv fv_loader.sv --top fv_loader
age: read_slang -D FORMAL -I . -G RSP_DEPTH=2 -G MC_CLKS=4 -G GROUP=4 -G LEMMAS=2 bedrock_pkg.sv bedrock_loader_pkg.sv bedrock_ecc_enc.sv bedrock_ecc_dec.sv bedrock_loader_check.sv bedrock_loader_hold.sv bedrock_loader_mem.sv bedrock_loader_cq.sv bedrock_loader.sv fv_loader.sv --top fv_loader
cover: read_slang -D FORMAL -I . -G LEMMAS=0 bedrock_pkg.sv bedrock_loader_pkg.sv bedrock_ecc_enc.sv bedrock_ecc_dec.sv bedrock_loader_check.sv bedrock_loader_hold.sv bedrock_loader_mem.sv bedrock_loader_cq.sv bedrock_loader.sv fv_loader.sv --top fv_loader
prep -top fv_loader

[files]
rtl/bedrock_pkg.sv
rtl/bedrock_assert.svh
rtl/stream/bedrock_loader_pkg.sv
rtl/mem/bedrock_ecc_enc.sv
rtl/mem/bedrock_ecc_dec.sv
rtl/stream/bedrock_loader_check.sv
rtl/stream/bedrock_loader_hold.sv
rtl/stream/bedrock_loader_mem.sv
rtl/stream/bedrock_loader_cq.sv
rtl/stream/bedrock_loader.sv
formal/fv_loader.sv
