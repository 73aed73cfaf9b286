#ifndef DKT_REGS_H
#define DKT_REGS_H

/* Dickite-TLB has no memory-mapped registers. Software reaches it through the
 * fence instructions and the CSR values that the cores pass on each request,
 * and sees its answers as exceptions. These are the encodings at its ports. */

/* request operation */
#define DKT_OP_TRANSLATE 0u
#define DKT_OP_SFENCE_VMA 1u
#define DKT_OP_HFENCE_VVMA 2u
#define DKT_OP_HFENCE_GVMA 3u

/* access type */
#define DKT_ACC_LOAD 0u
#define DKT_ACC_STORE 1u
#define DKT_ACC_EXEC 2u

/* satp, vsatp and hgatp mode field */
#define DKT_MODE_BARE 0u
#define DKT_MODE_SV39 8u
#define DKT_MODE_SV48 9u
#define DKT_MODE_SV39X4 8u
#define DKT_MODE_SV48X4 9u

/* response status */
#define DKT_RESP_OK 0u
#define DKT_RESP_PAGE_FAULT 1u
#define DKT_RESP_GUEST_PAGE_FAULT 2u
#define DKT_RESP_ACCESS_FAULT 3u

/* response page size */
#define DKT_SIZE_4K 0u
#define DKT_SIZE_64K 1u
#define DKT_SIZE_2M 2u
#define DKT_SIZE_1G 3u

/* exception codes */
#define DKT_EXC_INST_ACCESS 1u
#define DKT_EXC_LOAD_ACCESS 5u
#define DKT_EXC_STORE_ACCESS 7u
#define DKT_EXC_INST_PAGE 12u
#define DKT_EXC_LOAD_PAGE 13u
#define DKT_EXC_STORE_PAGE 15u
#define DKT_EXC_INST_GUEST_PAGE 20u
#define DKT_EXC_LOAD_GUEST_PAGE 21u
#define DKT_EXC_STORE_GUEST_PAGE 23u

/* response perm field */
#define DKT_PERM_U (1u << 0)
#define DKT_PERM_X (1u << 1)
#define DKT_PERM_W (1u << 2)
#define DKT_PERM_R (1u << 3)

/* shootdown flit, bit positions and widths in the 96-bit flit */
#define DKT_FLIT_WIDTH 96u
#define DKT_FLIT_MSG_LSB 93u
#define DKT_FLIT_MSG_WIDTH 3u
#define DKT_FLIT_ORIGIN_LSB 90u
#define DKT_FLIT_ORIGIN_WIDTH 3u
#define DKT_FLIT_TAG_LSB 86u
#define DKT_FLIT_TAG_WIDTH 4u
#define DKT_FLIT_OP_LSB 84u
#define DKT_FLIT_OP_WIDTH 2u
#define DKT_FLIT_VIRT_BIT 83u
#define DKT_FLIT_RS1_X0_BIT 82u
#define DKT_FLIT_RS2_X0_BIT 81u
#define DKT_FLIT_VMID_LSB 67u
#define DKT_FLIT_VMID_WIDTH 14u
#define DKT_FLIT_RS2_LSB 51u
#define DKT_FLIT_RS2_WIDTH 16u
#define DKT_FLIT_PAGE_LSB 13u
#define DKT_FLIT_PAGE_WIDTH 38u
#define DKT_FLIT_HOLD_BIT 12u

#define DKT_MSG_REQUEST 0u
#define DKT_MSG_APPLY 1u
#define DKT_MSG_ACK 2u
#define DKT_MSG_DONE 3u
#define DKT_MSG_HOLD 4u

/* shootdown credit pulses, bit per message class, and credits per class */
#define DKT_CREDIT_REQUEST_BIT 0u
#define DKT_CREDIT_RESPONSE_BIT 1u
#define DKT_SDN_CREDITS 4u

/* straps, bit positions and widths in strap_i */
#define DKT_STRAP_WIDTH 6u
#define DKT_STRAP_INSTANCE_LSB 3u
#define DKT_STRAP_INSTANCE_WIDTH 3u
#define DKT_STRAP_ROOT_BIT 2u
#define DKT_STRAP_CHILD_LSB 0u
#define DKT_STRAP_CHILD_WIDTH 2u

#endif
