// Shared widths, encodings and sizes of the Delmar IFU.
`ifndef DMI_DEFS_VH
`define DMI_DEFS_VH

// ADDRESSES
`define DMI_VA_W 64  // PC and virtual address at every port
`define DMI_PA_W 56
`define DMI_PPN_W 44
`define DMI_VPN_W 36  // Sv48 VPN, Sv39 uses the low 27 bits
`define DMI_ASID_W 16
`define DMI_PAGE_OFF_W 12
`define DMI_PRIV_W 2
`define DMI_SATP_W 64

// PRIVILEGE AND SATP
`define DMI_PRIV_U 2'd0
`define DMI_PRIV_S 2'd1
`define DMI_PRIV_M 2'd3
`define DMI_SATP_MODE_BARE 4'd0
`define DMI_SATP_MODE_SV39 4'd8
`define DMI_SATP_MODE_SV48 4'd9

// FETCH BLOCK AND LINE
`define DMI_BLOCK_BYTES 32
`define DMI_BLOCK_HW 16  // halfword parcels in a block
`define DMI_HW_IDX_W 4  // halfword offset inside a block
`define DMI_BLOCK_DATA_W 256
`define DMI_LINE_BYTES 64
`define DMI_LINE_OFF_W 6
`define DMI_HALF_LINE_W 256
`define DMI_SET_W 8  // L1I set index, VA[13:6]
`define DMI_WAYS 4
`define DMI_WAY_W 2
`define DMI_TAG_W 44  // physical page number

// DECODE PORT
`define DMI_LANES 8
`define DMI_INST_W 32

// CONTROL-FLOW TYPES (predecode, BTB slots, decode lanes)
`define DMI_CFI_W 3
`define DMI_CFI_NONE 3'd0
`define DMI_CFI_BRANCH 3'd1  // conditional branch
`define DMI_CFI_JUMP 3'd2  // jal without link
`define DMI_CFI_CALL 3'd3  // jal with link
`define DMI_CFI_IJUMP 3'd4  // jalr without link
`define DMI_CFI_ICALL 3'd5  // jalr with link, rs1 not a link register
`define DMI_CFI_RET 3'd6  // jalr, rs1 link, rd not a link register
`define DMI_CFI_RETCALL 3'd7  // jalr, rs1 and rd link and different: pop then push

// REDIRECT KINDS
`define DMI_KIND_W 4
`define DMI_KIND_BRANCH_NT 4'd0
`define DMI_KIND_BRANCH_T 4'd1
`define DMI_KIND_JUMP 4'd2
`define DMI_KIND_CALL 4'd3
`define DMI_KIND_IJUMP 4'd4
`define DMI_KIND_ICALL 4'd5
`define DMI_KIND_RET 4'd6
`define DMI_KIND_RETCALL 4'd7
`define DMI_KIND_EXCEPT 4'd8
`define DMI_KIND_REFETCH 4'd9

// REDIRECT SOURCES (priority order, backend first)
`define DMI_SRC_W 2
`define DMI_SRC_BACKEND 2'd0
`define DMI_SRC_PREDECODE 2'd1
`define DMI_SRC_P3 2'd2
`define DMI_SRC_P2 2'd3

// FETCH FAULTS
`define DMI_FAULT_W 2
`define DMI_FAULT_NONE 2'd0
`define DMI_FAULT_PAGE 2'd1  // instruction page fault, cause 12
`define DMI_FAULT_ACCESS 2'd2  // instruction access fault, cause 1

// FENCE KINDS
`define DMI_FENCE_W 1
`define DMI_FENCE_I 1'd0
`define DMI_FENCE_SFENCE_VMA 1'd1

// L2 TLB PAGE LEVELS
`define DMI_LEVEL_W 2
`define DMI_LEVEL_4K 2'd0
`define DMI_LEVEL_2M 2'd1
`define DMI_LEVEL_1G 2'd2
`define DMI_LEVEL_512G 2'd3

// PMP AND PMA
`define DMI_PMP_ENTRIES 16
`define DMI_PMP_CFG_W 8
`define DMI_PMP_ADDR_W 54  // pmpaddr holds PA[55:2]
`define DMI_PMA_REGIONS 8
`define DMI_PMA_PAGE_W 44  // region bounds in 4 KiB pages
`define DMI_PMA_ATTR_W 3
`define DMI_PMA_VALID 0
`define DMI_PMA_EXEC 1
`define DMI_PMA_CACHE 2

// AXI4 READ PORT
`define DMI_AXI_ADDR_W 56
`define DMI_AXI_DATA_W 256
`define DMI_AXI_ID_W 4
`define DMI_AXI_BURST_WRAP 2'b10
`define DMI_AXI_SIZE_32B 3'b101
`define DMI_AXI_RESP_OKAY 2'b00
`define DMI_AXI_RESP_EXOKAY 2'b01
`define DMI_AXI_RESP_SLVERR 2'b10
`define DMI_AXI_RESP_DECERR 2'b11
`define DMI_AXI_CACHE_WB 4'b1111  // cacheable line fill
`define DMI_AXI_CACHE_NC 4'b0010  // uncached fetch, modifiable
`define DMI_AXI_PROT_INST 3'b100

// REGISTER PORT
`define DMI_REG_ADDR_W 8
`define DMI_REG_DATA_W 64
`define DMI_REG_CTRL 8'h00
`define DMI_REG_LEAD 8'h08
`define DMI_REG_STATUS 8'h10
`define DMI_REG_DEMAND_MISS 8'h20
`define DMI_REG_MISS_STALL 8'h28
`define DMI_REG_PF_ISSUED 8'h30
`define DMI_REG_PF_USED 8'h38
`define DMI_REG_PF_LATE 8'h40
`define DMI_REG_PF_UNUSED 8'h48
`define DMI_REG_RAS_DROP 8'h50
`define DMI_LEAD_W 6

`endif
