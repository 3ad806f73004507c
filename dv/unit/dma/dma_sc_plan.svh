// dma_sc_plan: the scatters planned for one RX buffer frame, in the order they are presented:
// offset, length and free flag of each (free only on the last).
class dma_sc_plan;
  int          handle;
  int unsigned gen;
  int          size;
  int          off    [$];
  int          len    [$];
  bit          free   [$];
endclass
