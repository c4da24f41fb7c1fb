"""Host windows and translation to device physical addresses."""

from dataclasses import dataclass

GRANULE_SHIFT = 20
GRANULE_FIELD = (1 << 20) - 1


@dataclass
class Window:
    valid: bool = False
    host_base: int = 0  # host address bits 51:20
    size: int = 0  # MB
    dpa_base: int = 0  # DPA bits 39:20

    def hit(self, addr):
        granule = addr >> GRANULE_SHIFT
        return (
            self.valid
            and granule >= self.host_base
            and granule - self.host_base < self.size
        )

    def translate(self, addr):
        granule = addr >> GRANULE_SHIFT
        upper = (granule - self.host_base + self.dpa_base) & GRANULE_FIELD
        return (upper << GRANULE_SHIFT) | (addr & ((1 << GRANULE_SHIFT) - 1))

    def host_address(self, dpa):
        """Inverse translation, for snoop addresses and test stimulus."""
        upper = ((dpa >> GRANULE_SHIFT) - self.dpa_base) & GRANULE_FIELD
        return ((upper + self.host_base) << GRANULE_SHIFT) | (
            dpa & ((1 << GRANULE_SHIFT) - 1)
        )


class WindowSet:
    """The three windows and which of them each host searches."""

    def __init__(self, two_hosts):
        self.two_hosts = two_hosts
        self.windows = [Window(), Window(), Window()]

    def search_order(self, host):
        if not self.two_hosts:
            return [0]
        return [host, 2]

    def translate(self, host, addr):
        """DPA of a host address, or None when no window of the host hits."""
        for index in self.search_order(host):
            window = self.windows[index]
            if window.hit(addr):
                return window.translate(addr)
        return None
