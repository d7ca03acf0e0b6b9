// Functional coverage bins and coverage data files

#ifndef TB_COVER_H
#define TB_COVER_H

#include <cstdint>
#include <vector>

#include "tb_axi.h"
#include "verilated.h"

struct CaseSetup;

// Case and register events
void cover_case(const CaseSetup &setup);
void cover_apb_write(uint32_t addr, uint32_t data, uint64_t cycle);
void cover_step(uint64_t cycle, bool rst_n, bool qreq_n, bool qaccepted, bool qdeny, bool axi_busy);

// AXI events seen by the memory model
void cover_read_address(uint64_t addr, uint64_t cycle);
void cover_read_beat(uint64_t addr, unsigned resp, uint64_t cycle);
void cover_write_address(uint64_t addr, uint64_t cycle);
void cover_write_burst(const AxiAddress &aw, const std::vector<AxiWriteBeat> &beats, uint64_t cycle);
void cover_write_response(uint64_t addr, unsigned resp, uint64_t cycle);

// Write the RTL line and branch counts of one simulation context
void cover_write_rtl(VerilatedContext &context);

#endif
