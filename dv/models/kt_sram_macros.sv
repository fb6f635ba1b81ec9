// Simulation models of the PDK SRAM macros that the RAM wrappers can pick, each a shell around
// the behavioral body of its port count

`define KT_SRAM_1P_MACRO(name, words, addr_w, bits) \
module name (                            \
  input  logic              A_CLK,       \
  input  logic              A_MEN,       \
  input  logic              A_WEN,       \
  input  logic              A_REN,       \
  input  logic [addr_w-1:0] A_ADDR,      \
  input  logic [  bits-1:0] A_DIN,       \
  input  logic              A_DLY,       \
  output logic [  bits-1:0] A_DOUT,      \
  input  logic [  bits-1:0] A_BM,        \
  input  logic              A_BIST_CLK,  \
  input  logic              A_BIST_EN,   \
  input  logic              A_BIST_MEN,  \
  input  logic              A_BIST_WEN,  \
  input  logic              A_BIST_REN,  \
  input  logic [addr_w-1:0] A_BIST_ADDR, \
  input  logic [  bits-1:0] A_BIST_DIN,  \
  input  logic [  bits-1:0] A_BIST_BM    \
);                                       \
                                         \
  kt_sram_1p_model #(                    \
    .WORDS(words),                       \
    .BITS (bits)                         \
  ) u_model (                            \
    .*                                   \
  );                                     \
                                         \
endmodule

`define KT_SRAM_2P_MACRO(name, words, addr_w, bits) \
module name (                            \
  input  logic              A_CLK,       \
  input  logic              A_MEN,       \
  input  logic              A_WEN,       \
  input  logic              A_REN,       \
  input  logic [addr_w-1:0] A_ADDR,      \
  input  logic [  bits-1:0] A_DIN,       \
  input  logic              A_DLY,       \
  output logic [  bits-1:0] A_DOUT,      \
  input  logic [  bits-1:0] A_BM,        \
  input  logic              A_BIST_CLK,  \
  input  logic              A_BIST_EN,   \
  input  logic              A_BIST_MEN,  \
  input  logic              A_BIST_WEN,  \
  input  logic              A_BIST_REN,  \
  input  logic [addr_w-1:0] A_BIST_ADDR, \
  input  logic [  bits-1:0] A_BIST_DIN,  \
  input  logic [  bits-1:0] A_BIST_BM,   \
  input  logic              B_CLK,       \
  input  logic              B_MEN,       \
  input  logic              B_WEN,       \
  input  logic              B_REN,       \
  input  logic [addr_w-1:0] B_ADDR,      \
  input  logic [  bits-1:0] B_DIN,       \
  input  logic              B_DLY,       \
  output logic [  bits-1:0] B_DOUT,      \
  input  logic [  bits-1:0] B_BM,        \
  input  logic              B_BIST_CLK,  \
  input  logic              B_BIST_EN,   \
  input  logic              B_BIST_MEN,  \
  input  logic              B_BIST_WEN,  \
  input  logic              B_BIST_REN,  \
  input  logic [addr_w-1:0] B_BIST_ADDR, \
  input  logic [  bits-1:0] B_BIST_DIN,  \
  input  logic [  bits-1:0] B_BIST_BM    \
);                                       \
                                         \
  kt_sram_2p_model #(                    \
    .WORDS(words),                       \
    .BITS (bits)                         \
  ) u_model (                            \
    .*                                   \
  );                                     \
                                         \
endmodule

`KT_SRAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 10, 16)
`KT_SRAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist, 1024, 10, 32)
`KT_SRAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist, 256, 8, 32)
`KT_SRAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist, 512, 9, 16)
`KT_SRAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist, 512, 9, 32)
`KT_SRAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist, 1024, 10, 16)
`KT_SRAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist, 1024, 10, 32)
`KT_SRAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist, 256, 8, 32)
`KT_SRAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist, 512, 9, 16)
`KT_SRAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist, 512, 9, 32)

`undef KT_SRAM_1P_MACRO
`undef KT_SRAM_2P_MACRO
