# Cradock-TM

Cradock-TM is a shared-buffer traffic manager for the egress side of a 4x100G switch. It
admits packets from two 1,024-bit AXI4-Stream pipes, stores them in 256-byte buffers
grouped into 2 KiB nodes over sixteen memory channels, queues them on 16,384 linked-list
queues, schedules them by deficit weighted round robin, and sends them on two 1,024-bit
pipes of two ports each. The whole block runs on one 384 MHz clock.

Build D (`ctm_top_d`) drives sixteen 256-bit AXI4 channels to up to 1 GiB of external
memory. Build S (`ctm_top_s`) places a 1 MiB on-chip bank group on each channel.

## Block diagram

```
 s_axis[0] ──► ctm_ing[0] ─┐                        ┌─► ctm_rd[0] ─► ctm_egr[0] ──► m_axis[0]
                           ├─► ctm_adm ─► ctm_qm ───┤        ▲              │
 s_axis[1] ──► ctm_ing[1] ─┘      ▲      │  ▲   ▲   └─► ctm_rd[1] ─► ctm_egr[1] ──► m_axis[1]
      │                           │      │  │   │           ▲              │
      └──── staging ──► ctm_wr ◄──┼──────┘  │   └── ctm_sch ◄──────────────┤ corrections
                          │       │         │                │             │ releases
                          ▼       └── ctm_bufm ◄─────────────┼─────────────┘ node frees
                 16 AXI4 channels ─────────────────────────── read data
                 (build S: ctm_sram_chan x 16)

 APB ──► ctm_csr ◄──► ctm_ras ──► irq_o        pfc_xoff_o / pfc_pause_i
```

## Repository

| Path | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, and the build file lists `ctm_d.f`, `ctm_s.f`, `ctm_pnr.f` |
| `dv/` | Unit testbenches, the top-level environment and reference model, test lists, mutant table |
| `doc/` | Interface specification, architecture, design review, verification plan, protocol models |
| `model/` | Murphi models of the buffer lifecycle and the queue manager pipelines |
| `sw/` | C register header |
| `syn/` | Synthesis and layout configuration |

## Use

The test command is `make lint test elab`, which `.ci/run` calls. Other targets are
`make unit T=name`, `make model`, `make mutants` and `make perf`.
