from .khb_model import (
    Decision,
    ExpectedEvent,
    IdleDeposit,
    IdleOutcome,
    KhbModel,
    Range,
    Take,
    Time,
    Trigger,
    TriggerOutcome,
)

__all__ = [
    "Decision",
    "ExpectedEvent",
    "IdleDeposit",
    "IdleOutcome",
    "KhbModel",
    "Range",
    "Take",
    "Time",
    "Trigger",
    "TriggerOutcome",
]
