# Configuration unit, local time and register header. One stanza per test.
UCFG := dv/unit/config

TESTS += config_registers
config_registers_FILES := $(UCFG)/config_tb.f
config_registers_TOP := tb_pcp_config
config_registers_SEED := 1
config_registers_ARGS := +test=registers +sweep=3000
config_registers_RANDINIT :=

TESTS += config_commit
config_commit_FILES := $(UCFG)/config_tb.f
config_commit_TOP := tb_pcp_config
config_commit_SEED := 1
config_commit_ARGS := +test=commit
config_commit_RANDINIT :=

TESTS += config_table
config_table_FILES := $(UCFG)/config_tb.f
config_table_TOP := tb_pcp_config
config_table_SEED := 1
config_table_ARGS := +test=table +sweep=1500
config_table_RANDINIT :=

# a build with missing sectors and crystals
TESTS += config_table_small
config_table_small_FILES := $(UCFG)/config_tb.f
config_table_small_TOP := tb_pcp_config
config_table_small_SEED := 2
config_table_small_ARGS := +test=table +sweep=1500 -G N_SECTORS=5 -G N_CRYSTALS=1024
config_table_small_RANDINIT :=

TESTS += config_irq
config_irq_FILES := $(UCFG)/config_tb.f
config_irq_TOP := tb_pcp_config
config_irq_SEED := 1
config_irq_ARGS := +test=irq +sweep=4000
config_irq_RANDINIT :=

TESTS += config_reset
config_reset_FILES := $(UCFG)/config_tb.f
config_reset_TOP := tb_pcp_config
config_reset_SEED := 1
config_reset_ARGS := +test=reset
config_reset_RANDINIT :=

TESTS += config_random_init
config_random_init_FILES := $(UCFG)/config_tb.f
config_random_init_TOP := tb_pcp_config
config_random_init_SEED := 3
config_random_init_ARGS := +test=registers +sweep=1000
config_random_init_RANDINIT := pcp_config

TESTS += config_header_check
config_header_check_FILES := $(UCFG)/config_header_check.f
config_header_check_TOP := tb_pcp_header_check
config_header_check_SEED := 1
config_header_check_ARGS := +out=build/config/header
config_header_check_RANDINIT :=

# the register port through pcp_top, with the real crystal tables
TESTS += config_top
config_top_FILES := $(UCFG)/config_top.f
config_top_TOP := tb_pcp_top_config
config_top_SEED := 1
config_top_ARGS :=
config_top_RANDINIT :=

TESTS += config_top_small
config_top_small_FILES := $(UCFG)/config_top.f
config_top_small_TOP := tb_pcp_top_config
config_top_small_SEED := 2
config_top_small_ARGS := -G N_SECTORS=4 -G N_CRYSTALS=512
config_top_small_RANDINIT :=
