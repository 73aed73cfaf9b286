#include <string.h>

#include "../../../include/dkt_regs.h"

struct encoding {
  const char *name;
  unsigned value;
};

#define ENCODING(name) {#name, DKT_##name}

static const struct encoding encodings[] = {
    ENCODING(OP_TRANSLATE),         ENCODING(OP_SFENCE_VMA),
    ENCODING(OP_HFENCE_VVMA),       ENCODING(OP_HFENCE_GVMA),
    ENCODING(ACC_LOAD),             ENCODING(ACC_STORE),
    ENCODING(ACC_EXEC),             ENCODING(MODE_BARE),
    ENCODING(MODE_SV39),            ENCODING(MODE_SV48),
    ENCODING(MODE_SV39X4),          ENCODING(MODE_SV48X4),
    ENCODING(RESP_OK),              ENCODING(RESP_PAGE_FAULT),
    ENCODING(RESP_GUEST_PAGE_FAULT), ENCODING(RESP_ACCESS_FAULT),
    ENCODING(SIZE_4K),              ENCODING(SIZE_64K),
    ENCODING(SIZE_2M),              ENCODING(SIZE_1G),
    ENCODING(EXC_INST_ACCESS),      ENCODING(EXC_LOAD_ACCESS),
    ENCODING(EXC_STORE_ACCESS),     ENCODING(EXC_INST_PAGE),
    ENCODING(EXC_LOAD_PAGE),        ENCODING(EXC_STORE_PAGE),
    ENCODING(EXC_INST_GUEST_PAGE),  ENCODING(EXC_LOAD_GUEST_PAGE),
    ENCODING(EXC_STORE_GUEST_PAGE), ENCODING(PERM_U),
    ENCODING(PERM_X),               ENCODING(PERM_W),
    ENCODING(PERM_R),               ENCODING(FLIT_MSG_LSB),
    ENCODING(FLIT_ORIGIN_LSB),      ENCODING(FLIT_TAG_LSB),
    ENCODING(FLIT_OP_LSB),          ENCODING(FLIT_VIRT_BIT),
    ENCODING(FLIT_RS1_X0_BIT),      ENCODING(FLIT_RS2_X0_BIT),
    ENCODING(FLIT_VMID_LSB),        ENCODING(FLIT_RS2_LSB),
    ENCODING(FLIT_PAGE_LSB),        ENCODING(FLIT_HOLD_BIT),
    ENCODING(MSG_REQUEST),          ENCODING(MSG_APPLY),
    ENCODING(MSG_ACK),              ENCODING(MSG_DONE),
    ENCODING(MSG_HOLD),             ENCODING(CREDIT_REQUEST_BIT),
    ENCODING(CREDIT_RESPONSE_BIT),  ENCODING(SDN_CREDITS),
    ENCODING(STRAP_INSTANCE_LSB),   ENCODING(STRAP_ROOT_BIT),
    ENCODING(STRAP_CHILD_LSB),
};

#ifdef __cplusplus
extern "C" {
#endif

int dkt_regs_count(void) { return (int)(sizeof encodings / sizeof encodings[0]); }

const char *dkt_regs_name(int index) { return encodings[index].name; }

int dkt_regs_value(int index) { return (int)encodings[index].value; }

#ifdef __cplusplus
}
#endif
